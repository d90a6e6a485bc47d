`include "jtg_assert.svh"

module jtg_verifier
  import jtg_pkg::*;
  import jtg_cell_pkg::*;
  import jtg_builder_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      init_done_i,
    input  time_word_t                time_i,
    input  time_t                     step_history_i[StepHistory],
    input  time_t                     rx_corr_i,
    input  logic       [BeatBits-1:0] rx_tdata_i,
    input  logic       [KeepBits-1:0] rx_tkeep_i,
    input  logic                      rx_tlast_i,
    input  logic                      rx_tvalid_i,
    output logic                      rx_tready_o,
    output logic                      record_valid_o,
    output rx_record_t                record_o,
    output rx_event_t                 rx_event_o
);

  localparam int unsigned BankShift = $clog2(FLOWS_PER_PORT);
  localparam int unsigned TagLimit = NUM_PORTS * FLOWS_PER_PORT;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned LenFieldBits = 16;
  localparam int unsigned CountBits = $clog2(BeatBits + 1);
  localparam int unsigned CellErrorBits = $clog2(MaxBeats * BeatBits + 1);
  localparam int unsigned EndStages = 4;

  typedef logic [BeatCountBits-1:0] beat_index_t;
  typedef logic [LenFieldBits-1:0] len_field_t;
  typedef logic [CellErrorBits-1:0] cell_errors_t;

  // per-cell context from the first beat
  typedef struct packed {
    tag_t                tag;
    seq_t                seq;
    cell_len_t           length;
    beat_index_t         beats;
    trailer_slot_t       slot;
    logic [KeepBits-1:0] last_keep;
    logic                header_ok;
    logic                length_ok;
    logic                keep_bad;
    logic                misdelivered;
  } context_t;

  // cell end, carried to the record
  typedef struct packed {
    logic header_error;
    logic framing_error;
    logic crc_ok;
    tag_t tag;
    seq_t seq;
    cell_len_t length;
    logic misdelivered;
    cycle_t arrival_cycle;
  } ending_t;

  // input register
  logic                             in_valid_q;
  beat_t                            in_data_q;
  logic          [    KeepBits-1:0] in_keep_q;
  logic                             in_last_q;
  time_word_t                       in_time_q;
  time_t                            in_steps_q       [StepHistory];
  time_t                            in_corr_q;

  // framer
  logic                             live;
  logic                             first;
  logic                             overlong;
  logic                             cell_end;
  logic                             expect_last;
  beat_index_t                      beat_index;
  logic                             in_cell_q;
  beat_index_t                      beat_q;
  logic                             discard_q;

  // first-beat decode
  tag_t                             new_tag;
  len_field_t                       new_length;
  seq_t                             new_seq;
  header_check_t                    new_check;
  logic                             new_length_ok;
  logic                             new_tag_ok;
  context_t                         context_d;
  context_t                         context_q;

  // cell end checks
  logic                             end_keep_bad;
  logic                             count_bad;
  logic                             framing_bad;

  // CRC and payload
  crc32_t                           crc_in;
  crc32_t                           crc_d;
  crc32_t                           crc_q;
  beat_t                            crc_mask;
  beat_t                            payload_mask;
  beat_t                            expected;
  prbs_state_t                      state_d;
  prbs_state_t                      state_q;
  beat_t                            diff_q;
  logic                             diff_valid_q;
  logic                             diff_start_q;
  logic                             diff_end_q;

  // end pipeline
  logic          [   EndStages-1:0] end_valid_q;
  ending_t                          end_q            [  EndStages];
  crc32_t                           end_crc_q;
  crc32_t                           end_trailer_q;
  trailer_slot_t                    end_slot_q;
  crc32_t        [TrailerSlots-1:0] trailer_options;
  crc32_t                           trailer_expected;

  // bit errors and latency
  logic                             count_valid;
  logic                             count_start;
  logic                             count_end;
  logic          [   CountBits-1:0] count;
  cell_errors_t                     errors_acc_q;
  cell_errors_t                     errors_total;
  logic          [BitErrorBits-1:0] errors_reported;
  latency_t                         latency;
  logic                             stale;

  // outputs
  logic                             record_valid_q;
  rx_record_t                       record_q;
  rx_event_t                        event_q;
  logic                             ending;
  logic                             classified;

  assign rx_tready_o = init_done_i;

  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rx_tvalid_i && rx_tready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_tvalid_i && rx_tready_o) begin
      in_data_q  <= rx_tdata_i;
      in_keep_q  <= rx_tkeep_i;
      in_last_q  <= rx_tlast_i;
      in_time_q  <= time_i;
      in_steps_q <= step_history_i;
      in_corr_q  <= rx_corr_i;
    end
  end

  // framer
  // A cell that reaches its eighth beat without tlast ends there as a
  // framing error, and the beats up to its tlast are dropped.
  assign live = in_valid_q && !discard_q;
  assign first = !in_cell_q;
  assign beat_index = in_cell_q ? beat_q : '0;
  assign overlong = !in_last_q && (beat_index == beat_index_t'(MaxBeats - 1));
  assign cell_end = live && (in_last_q || overlong);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_cell_q <= 1'b0;
      beat_q <= '0;
      discard_q <= 1'b0;
    end else if (live) begin
      in_cell_q <= !cell_end;
      beat_q <= cell_end ? '0 : beat_index + 1'b1;
      discard_q <= overlong;
    end else if (in_valid_q && in_last_q) begin
      discard_q <= 1'b0;
    end
  end

  // first-beat decode
  assign new_tag = in_data_q[HdrTagByte*8+:TagBits];
  assign new_length = in_data_q[HdrLenByte*8+:LenFieldBits];
  assign new_seq = in_data_q[HdrSeqByte*8+:SeqBits];
  assign new_length_ok = new_length >= len_field_t'(MinCellBytes)
                      && new_length <= len_field_t'(MaxCellBytes) && new_length[1:0] == '0;
  assign new_tag_ok = 17'(new_tag) < 17'(TagLimit);

  always_comb begin
    for (int unsigned j = 0; j < HeaderCheckBits; j++) begin
      new_check[j] = HeaderCheckBase[j]
                   ^ (^(in_data_q[HeaderCheckInBits-1:0] & HeaderCheckRows[j]));
    end
  end

  always_comb begin
    context_d = context_q;
    if (first) begin
      context_d.tag = new_tag;
      context_d.seq = new_seq;
      context_d.length = cell_len_t'(new_length);
      context_d.beats = beat_index_t'((new_length + len_field_t'(BeatBytes - 1)) >> BeatShift);
      context_d.slot = trailer_slot_t'((new_length - len_field_t'(TrailerBytes)) >> 2);
      context_d.last_keep = low_bytes(6'((new_length - 1'b1) & len_field_t'(BeatBytes - 1)) + 1'b1);
      context_d.header_ok = new_tag_ok && (new_check == in_data_q[HdrCheckByte*8+:HeaderCheckBits]);
      context_d.length_ok = new_length_ok;
      context_d.keep_bad = 1'b0;
      context_d.misdelivered = (new_tag >> BankShift) != tag_t'(PORT);
    end
    if (!cell_end) begin
      context_d.keep_bad = context_d.keep_bad || !(&in_keep_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (live) begin
      context_q <= context_d;
    end
  end

  // cell end checks
  assign end_keep_bad = in_keep_q != context_d.last_keep;
  assign count_bad = (beat_index + 1'b1) != context_d.beats;
  assign framing_bad = !context_d.length_ok || count_bad || context_d.keep_bad || end_keep_bad
                    || overlong;

  // CRC over bytes 0 to L - 5
  // The last beat enters with its trailer and pad bytes cleared, so the
  // register has run 32 - r bytes past the message. The check shifts the
  // received trailer by as many zero bytes instead of trimming the data.
  assign expect_last = !first && (beat_index + 1'b1 == context_q.beats);
  assign crc_in = first ? Crc32Init : crc_q;
  assign crc_mask = expect_last ? keep_to_mask(low_bytes(6'({context_q.slot, 2'b00}))) : '1;
  assign payload_mask = first ? '0 : crc_mask;

  always_comb begin
    for (int unsigned j = 0; j < CrcBits; j++) begin
      crc_d[j] = ^({crc_in, in_data_q & crc_mask} & CrcBeatRows[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (live) begin
      crc_q <= crc_d;
    end
  end

  // payload reference
  always_comb begin
    for (int unsigned j = 0; j < BeatBits; j++) begin
      expected[j] = ^(state_q & PrbsBeatRows[j]);
    end
    for (int unsigned j = 0; j < PrbsBits; j++) begin
      state_d[j] = ^(state_q & PrbsAdvanceRows[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (live) begin
      state_q <= first ? prbs_seed(new_tag, new_seq) : state_d;
      diff_q  <= (in_data_q ^ expected) & payload_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      diff_start_q <= 1'b0;
      diff_end_q   <= 1'b0;
    end else begin
      diff_valid_q <= live;
      diff_start_q <= live && first;
      diff_end_q   <= cell_end;
    end
  end

  jtg_verifier_popcount u_popcount (
      .clk_i,
      .rst_ni,
      .valid_i(diff_valid_q),
      .start_i(diff_start_q),
      .end_i  (diff_end_q),
      .diff_i (diff_q),
      .valid_o(count_valid),
      .start_o(count_start),
      .end_o  (count_end),
      .count_o(count)
  );

  jtg_verifier_latency u_latency (
      .clk_i,
      .rst_ni,
      .first_i       (live && first),
      .now_i         (in_time_q.now),
      .epoch_i       (in_time_q.epoch),
      .step_history_i(in_steps_q),
      .rx_corr_i     (in_corr_q),
      .stamp_i       (in_data_q[HdrTimeByte*8+:TimeBits]),
      .stamp_epoch_i (in_data_q[HdrEpochByte*8+:EpochBits]),
      .latency_o     (latency),
      .stale_o       (stale)
  );

  // end pipeline
  // The arrival cycle is that of the ending beat, so the record leaves a fixed
  // number of cycles after it however the beats of the cell were spaced.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= '0;
    end else begin
      end_valid_q <= {end_valid_q[EndStages-2:0], cell_end};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_end) begin
      end_q[0].header_error <= !context_d.header_ok;
      end_q[0].framing_error <= context_d.header_ok && framing_bad;
      end_q[0].crc_ok <= 1'b0;
      end_q[0].tag <= context_d.tag;
      end_q[0].seq <= context_d.seq;
      end_q[0].length <= context_d.length;
      end_q[0].misdelivered <= context_d.misdelivered;
      end_q[0].arrival_cycle <= in_time_q.cycle;
      end_crc_q <= crc_d;
      end_trailer_q <= in_data_q[{context_q.slot, 5'b00000}+:CrcBits];
      end_slot_q <= context_q.slot;
    end
    for (int unsigned stage = 1; stage < EndStages; stage++) begin
      end_q[stage] <= end_q[stage-1];
    end
    end_q[1].crc_ok <= (end_crc_q == trailer_expected);
  end

  // expected register: trailer shifted through 32 - r zero bytes
  always_comb begin
    for (int unsigned s = 0; s < TrailerSlots; s++) begin
      for (int unsigned j = 0; j < CrcBits; j++) begin
        trailer_options[s][j] = ^(crc32_final(end_trailer_q) & TrailerShiftSet[s][j]);
      end
    end
    trailer_expected = trailer_options[~end_slot_q];
  end

  // bit errors per cell
  always_comb begin
    errors_total = cell_errors_t'(count);
    if (!count_start) begin
      errors_total += errors_acc_q;
    end
    errors_reported = (errors_total > cell_errors_t'({BitErrorBits{1'b1}})) ? '1
                    : BitErrorBits'(errors_total);
  end

  always_ff @(posedge clk_i) begin
    if (count_valid) begin
      errors_acc_q <= errors_total;
    end
  end

  // record and event
  // The latency stage holds its result from four cycles after a first beat
  // until four cycles after the next one. A cell ending at cycle e is read
  // here at e + 4, inside that window, so the two pipelines need no tag.
  assign ending = end_valid_q[EndStages-1];
  assign classified = ending && !end_q[EndStages-1].header_error
                   && !end_q[EndStages-1].framing_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      record_valid_q <= classified;
      event_q.cell_valid <= ending;
      event_q.header_error <= ending && end_q[EndStages-1].header_error;
      event_q.framing_error <= ending && end_q[EndStages-1].framing_error;
      event_q.crc_error <= classified && !end_q[EndStages-1].crc_ok;
      event_q.stale <= classified && stale;
      event_q.misdelivered <= classified && end_q[EndStages-1].misdelivered;
      event_q.arrival_cycle <= ending ? end_q[EndStages-1].arrival_cycle : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (classified) begin
      record_q.flow <= end_q[EndStages-1].tag;
      record_q.seq <= end_q[EndStages-1].seq;
      record_q.length <= end_q[EndStages-1].length;
      record_q.latency <= latency;
      record_q.latency_valid <= end_q[EndStages-1].crc_ok && !stale;
      record_q.crc_ok <= end_q[EndStages-1].crc_ok;
      record_q.stale <= stale;
      record_q.bit_errors <= errors_reported;
      record_q.arrival_port <= port_t'(PORT);
      record_q.arrival_cycle <= end_q[EndStages-1].arrival_cycle;
      record_q.misdelivered <= end_q[EndStages-1].misdelivered;
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign rx_event_o = event_q;

  // receiver handshake
  `JTG_ASSERT_STATIC(PortInRange, PORT < NUM_PORTS)
  `JTG_ASSERT_STATIC(TagsFit, TagLimit <= (1 << TagBits))
  `JTG_ASSERT(ReadyStaysHigh, rx_tready_o |=> rx_tready_o)
  `JTG_ASSERT(BeatKnown, rx_tvalid_i && rx_tready_o |-> !$isunknown({rx_tkeep_i, rx_tlast_i}))

  // pipelines line up
  `JTG_ASSERT(CountEndsWithCell, end_valid_q[EndStages-1] == (count_valid && count_end))

  // one class per cell
  `JTG_ASSERT(OneClass, end_valid_q[0] |-> $onehot
                        ({end_q[0].header_error, end_q[0].framing_error,
                          !end_q[0].header_error && !end_q[0].framing_error}))
  `JTG_ASSERT(
      RecordOnlyForClassified,
      record_valid_o == (rx_event_o.cell_valid && !rx_event_o.header_error && !rx_event_o.framing_error))
  `JTG_ASSERT(RecordSpacing, record_valid_o |=> !record_valid_o)

  // the slow path's order rests on this delay
  `JTG_ASSERT_STATIC(RecordDelayMatches, RecordDelay == EndStages + 2)
  `JTG_ASSERT(RecordAtArrivalDelay,
              record_valid_o |-> (time_i.cycle - record_o.arrival_cycle) == cycle_t'(RecordDelay))
  `JTG_ASSERT(EventAtArrivalDelay,
              rx_event_o.cell_valid |->
              (time_i.cycle - rx_event_o.arrival_cycle) == cycle_t'(RecordDelay))
  `JTG_ASSERT(LatencyOnlyWhenValid,
              record_valid_o |-> record_o.latency_valid == (record_o.crc_ok && !record_o.stale))
  `JTG_ASSERT(RecordKnown, record_valid_o |-> !$isunknown(record_o))
  `JTG_ASSERT_KNOWN(OutputControlKnown, {rx_tready_o, record_valid_o, rx_event_o})

endmodule
