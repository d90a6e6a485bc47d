`include "jtg_assert.svh"

module jtg_builder
  import jtg_pkg::*;
  import jtg_cell_pkg::*;
  import jtg_builder_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  time_word_t                       time_i,
    input  time_word_t                       time_ahead_i,
    input  time_t                            tx_corr_i,
    input  logic                             start_i,
    input  logic                             running_i,
    input  logic                             desc_valid_i,
    input  desc_commit_t                     desc_i,
    input  desc_store_t                      desc_store_i,
    output logic                             desc_ready_o,
    output logic         [     BeatBits-1:0] tx_tdata_o,
    output logic         [     KeepBits-1:0] tx_tkeep_o,
    output logic                             tx_tlast_o,
    output logic                             tx_tvalid_o,
    input  logic                             tx_tready_i,
    output logic                             accept_valid_o,
    output accept_info_t                     accept_o,
    output logic         [BeatCountBits-1:0] free_beats_o,
    output logic                             idle_o,
    output tx_event_t                        tx_event_o
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned StampLsb = HdrEpochByte * 8;
  localparam int unsigned StampBits = EpochBits + TimeBits;
  localparam int unsigned LenFieldBits = 16;
  localparam int unsigned StampSegments = 4;
  localparam int unsigned SegmentBits = TimeBits / StampSegments;
  localparam int unsigned CycleHalf = CycleBits / 2;
  localparam int unsigned DueLimitLead = 3;
  localparam beat_t HeaderFieldMask = header_field_mask();

  typedef logic [BeatCountBits-1:0] beat_index_t;
  typedef logic [StampBits-1:0] stamp_t;
  typedef logic [SegmentBits-1:0] segment_t;
  typedef logic [CycleHalf-1:0] cycle_half_t;

  // a wide sum kept as its low half, the carry out of it and both upper halves
  typedef struct packed {
    logic        carry;
    cycle_half_t high_plain;
    cycle_half_t high_carry;
    cycle_half_t low;
  } cycle_split_t;

  function automatic cycle_t cycle_join(cycle_split_t value);
    return {value.carry ? value.high_carry : value.high_plain, value.low};
  endfunction

  typedef struct packed {
    logic [15:0] flow;
    tag_t              tag;
    channel_t          channel;
    cell_len_t         length;
    seq_t              seq;
    cycle_t            due;
    header_check_t     check;
    prbs_state_t       seed;
    beat_index_t       beats;
    trailer_slot_t     slot;
  } staged_t;

  function automatic beat_t header_field_mask();
    beat_t mask;
    mask = '0;
    mask[HdrTagByte*8+:TagBits] = '1;
    mask[HdrLenByte*8+:LenBits] = '1;
    mask[HdrSeqByte*8+:SeqBits] = '1;
    mask[HdrChannelByte*8+:ChannelBits] = '1;
    mask[HdrCheckByte*8+:HeaderCheckBits] = '1;
    mask[StampLsb+:StampBits] = '1;
    return mask;
  endfunction

  // checked header bytes 0 to 20
  function automatic logic [HeaderCheckInBits-1:0] header_bytes(tag_t tag, cell_len_t length,
                                                                seq_t seq, channel_t channel);
    logic [HeaderCheckInBits-1:0] bytes;
    bytes = '0;
    bytes[HdrTagByte*8+:TagBits] = tag;
    bytes[HdrLenByte*8+:LenFieldBits] = LenFieldBits'(length);
    bytes[HdrSeqByte*8+:SeqBits] = seq;
    bytes[HdrChannelByte*8+:ChannelBits] = channel;
    return bytes;
  endfunction

  logic                                  load;
  logic                                  fill_q;
  logic                                  launch;
  logic                                  accept;
  logic                                  step;
  logic                                  due_reached_new;
  logic                                  due_reached_staged;
  time_t                                 tx_corr_q;
  segment_t      [    StampSegments-1:0] stamp_plain_d;
  segment_t      [    StampSegments-1:0] stamp_plain_q;
  segment_t      [    StampSegments-1:1] stamp_set_d;
  segment_t      [    StampSegments-1:1] stamp_set_q;
  logic          [    StampSegments-1:1] stamp_carry_d;
  logic          [    StampSegments-1:1] stamp_carry_q;
  time_t                                 stamp_time;
  epoch_t                                stamp_epoch_q;
  stamp_t                                stamp;
  beat_t                                 presented;
  cycle_t                                due_limit_q;

  // staged slot
  logic                                  staged_valid_d;
  logic                                  staged_valid_q;
  staged_t                               staged_d;
  staged_t                               staged_q;
  staged_t                               staged_cell;
  logic                                  staged_due_ok_d;
  logic                                  staged_due_ok_q;
  logic          [HeaderCheckInBits-1:0] new_header;
  header_check_t                         new_check;

  // sending cell
  logic                                  tx_valid_d;
  logic                                  tx_valid_q;
  logic                                  first_d;
  logic                                  first_q;
  logic                                  last_d;
  logic                                  last_q;
  beat_index_t                           beat_d;
  beat_index_t                           beat_q;
  beat_index_t                           beats_d;
  beat_index_t                           beats_q;
  trailer_slot_t                         slot_d;
  trailer_slot_t                         slot_q;
  logic          [                 15:0] flow_d;
  logic          [                 15:0] flow_q;
  cycle_t                                due_d;
  cycle_t                                due_q;
  cell_len_t                             length_d;
  cell_len_t                             length_q;
  beat_t                                 data_d;
  beat_t                                 data_q;
  logic          [         KeepBits-1:0] keep_d;
  logic          [         KeepBits-1:0] keep_q;
  crc32_t                                crc_d;
  crc32_t                                crc_q;
  prbs_state_t                           state_d;
  prbs_state_t                           state_q;
  crc32_t                                tail_d;
  crc32_t                                tail_q;

  // next beat and trailer
  beat_t                                 payload_next;
  prbs_state_t                           state_next;
  crc32_t                                crc_next;
  crc32_t                                first_tail;
  crc32_t        [     TrailerSlots-1:0] tail_options;
  crc32_t                                header_tail;
  crc32_t        [     TrailerSlots-1:0] shift_options;
  crc32_t                                trailer;
  beat_t                                 last_beat;
  logic          [         KeepBits-1:0] last_keep;

  // scheduler and statistics reports
  cycle_t                                slip_now;
  cycle_split_t                          slip_q;
  logic                                  accept_valid_q;
  logic          [                 15:0] accept_flow_q;
  tx_event_t                             tx_event_q;
  beat_index_t                           new_beats;
  logic          [                  1:0] plan_launch;
  beat_index_t   [                  1:0] present_beats;
  beat_index_t                           free_beats_q;

  assign accept = tx_valid_q && tx_tready_i;
  assign step   = accept && !last_q;
  assign load   = desc_valid_i && desc_ready_o;
  assign launch = staged_valid_q && staged_due_ok_q && (!tx_valid_q || (last_q && tx_tready_i));

  // stamp of the next cycle
  // Each upper 16-bit segment is summed for both carries in and both sums are
  // registered. The carries into the segments are resolved ahead of the flops
  // and pick the sums after them. A select ahead of the flops lets synthesis
  // fold the pair back into one 64-bit ripple chain.
  always_comb begin
    logic carry;
    logic carry_plain;
    logic carry_set;
    segment_t time_segment;
    segment_t corr_segment;
    {carry, stamp_plain_d[0]} = {1'b0, time_ahead_i.now[SegmentBits-1:0]}
        + {1'b0, tx_corr_q[SegmentBits-1:0]};
    for (int unsigned s = 1; s < StampSegments; s++) begin
      time_segment = time_ahead_i.now[s*SegmentBits+:SegmentBits];
      corr_segment = tx_corr_q[s*SegmentBits+:SegmentBits];
      {carry_plain, stamp_plain_d[s]} = {1'b0, time_segment} + {1'b0, corr_segment};
      {carry_set, stamp_set_d[s]} = {1'b0, time_segment} + {1'b0, corr_segment} + 1'b1;
      stamp_carry_d[s] = carry;
      carry = carry ? carry_set : carry_plain;
    end
  end

  always_ff @(posedge clk_i) begin
    tx_corr_q     <= tx_corr_i;
    stamp_plain_q <= stamp_plain_d;
    stamp_set_q   <= stamp_set_d;
    stamp_carry_q <= stamp_carry_d;
    stamp_epoch_q <= time_ahead_i.epoch;
  end

  always_comb begin
    stamp_time[SegmentBits-1:0] = stamp_plain_q[0];
    for (int unsigned s = 1; s < StampSegments; s++) begin
      stamp_time[s*SegmentBits+:SegmentBits] = stamp_carry_q[s] ? stamp_set_q[s] : stamp_plain_q[s];
    end
  end

  assign stamp = {stamp_time, stamp_epoch_q};

  always_comb begin
    presented = data_q;
    if (first_q) begin
      presented[StampLsb+:StampBits] = stamp;
    end
  end

  // copies of the run cycle, at its own count and three cycles ahead
  cycle_t run_cycle;
  cycle_t limit_base;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          ('0)
  ) u_run_cycle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(run_cycle)
  );

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(DueLimitLead))
  ) u_limit_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(limit_base)
  );

  // due check one cycle ahead
  // A staged cell may start in the next cycle when its due cycle is at most
  // the run cycle after that, that is the current run cycle plus 2. The limit
  // is the run cycle before plus 3, registered from the copy three cycles
  // ahead. The due is within the limit when bit 47 of limit - due is clear,
  // which holds across 2^47 and 2^48. The difference is split in halves
  // because synthesis builds 48-bit subtractions as ripple chains. After the
  // run stops a chosen cell starts as soon as the port is free.
  function automatic logic due_within(cycle_t due, cycle_t limit);
    cycle_half_t high_plain;
    cycle_half_t high_borrow;
    logic borrow;
    borrow = limit[CycleHalf-1:0] < due[CycleHalf-1:0];
    high_plain = limit[CycleBits-1:CycleHalf] - due[CycleBits-1:CycleHalf];
    high_borrow = limit[CycleBits-1:CycleHalf] + ~due[CycleBits-1:CycleHalf];
    return !(borrow ? high_borrow[CycleHalf-1] : high_plain[CycleHalf-1]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_limit_q <= cycle_t'(DueLimitLead) - cycle_t'(1);
    end else begin
      due_limit_q <= limit_base;
    end
  end

  assign due_reached_new = due_within(desc_i.due, due_limit_q) || !running_i;
  assign due_reached_staged = due_within(staged_q.due, due_limit_q) || !running_i;

  // store half of the descriptor, one cycle after the load
  assign new_header = header_bytes(
      desc_store_i.tag, desc_store_i.length, desc_store_i.seq, staged_q.channel
  );
  assign new_beats = beat_index_t'((desc_store_i.length + cell_len_t'(BeatBytes - 1)) >> BeatShift);

  always_comb begin
    for (int unsigned j = 0; j < HeaderCheckBits; j++) begin
      new_check[j] = HeaderCheckBase[j] ^ (^(new_header & HeaderCheckRows[j]));
    end
  end

  // The store half goes straight to launch in the cycle it arrives and is
  // kept in the staged slot for a later launch.
  always_comb begin
    staged_cell = staged_q;
    if (fill_q) begin
      staged_cell.tag = desc_store_i.tag;
      staged_cell.length = desc_store_i.length;
      staged_cell.seq = desc_store_i.seq;
      staged_cell.check = new_check;
      staged_cell.seed = prbs_seed(desc_store_i.tag, desc_store_i.seq);
      staged_cell.beats = new_beats;
      staged_cell.slot = trailer_slot_t'((desc_store_i.length - cell_len_t'(TrailerBytes)) >> 2);
    end
  end

  // staged slot
  always_comb begin
    staged_valid_d = staged_valid_q;
    staged_d = staged_cell;
    staged_due_ok_d = staged_due_ok_q || due_reached_staged;
    if (load) begin
      staged_valid_d = 1'b1;
      staged_d.flow = desc_i.flow;
      staged_d.channel = desc_i.channel;
      staged_d.due = desc_i.due;
      staged_due_ok_d = due_reached_new;
    end else if (launch) begin
      staged_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q  <= 1'b0;
      staged_due_ok_q <= 1'b0;
      fill_q          <= 1'b0;
    end else begin
      staged_valid_q  <= staged_valid_d;
      staged_due_ok_q <= staged_due_ok_d;
      fill_q          <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load || fill_q) begin
      staged_q <= staged_d;
    end
  end

  // payload generator
  always_comb begin
    for (int unsigned j = 0; j < BeatBits; j++) begin
      payload_next[j] = ^(state_q & PrbsBeatRows[j]);
    end
    for (int unsigned j = 0; j < PrbsBits; j++) begin
      state_next[j] = ^(state_q & PrbsAdvanceRows[j]);
    end
  end

  // running CRC over the presented beat
  always_comb begin
    for (int unsigned j = 0; j < CrcBits; j++) begin
      crc_next[j] = ^({crc_q, presented} & CrcBeatRows[j]);
      first_tail[j] = ^(state_q & FirstPayloadRows[j]);
      header_tail[j] = HeaderTailInit[j] ^ (^(presented & HeaderFieldMask & HeaderTailRows[j]));
    end
    for (int unsigned s = 0; s < TrailerSlots; s++) begin
      for (int unsigned j = 0; j < CrcBits; j++) begin
        tail_options[s][j]  = ^(state_q & PayloadTailSet[s][j]);
        shift_options[s][j] = ^(crc_q & BeatTrailerShiftSet[s][j]);
      end
    end
  end

  // trailer of the beat after the presented one
  // A two-beat cell takes its trailer from the first beat as presented, so
  // the stamp accepted in this cycle is folded in here. Longer cells fold it
  // through crc_q, which the first-beat accept loads. The first payload term
  // is formed from the seed in state_q while the first beat is presented,
  // which keeps it off the cycle that computes the seed.
  assign trailer = crc32_final(
      first_q ? (header_tail ^ first_tail) : (shift_options[slot_q] ^ tail_q)
  );

  always_comb begin
    last_keep = low_bytes({slot_q, 2'b00} + 6'(TrailerBytes));
    last_beat = payload_next & keep_to_mask(low_bytes(6'({slot_q, 2'b00})));
    last_beat |= beat_t'(trailer) << ({slot_q, 5'b00000});
  end

  // sending cell
  always_comb begin
    tx_valid_d = tx_valid_q;
    first_d = first_q;
    last_d = last_q;
    beat_d = beat_q;
    beats_d = beats_q;
    slot_d = slot_q;
    flow_d = flow_q;
    due_d = due_q;
    length_d = length_q;
    data_d = data_q;
    keep_d = keep_q;
    crc_d = crc_q;
    state_d = state_q;
    tail_d = tail_q;
    if (launch) begin
      tx_valid_d = 1'b1;
      first_d = 1'b1;
      last_d = 1'b0;
      beat_d = '0;
      beats_d = staged_cell.beats;
      slot_d = staged_cell.slot;
      flow_d = staged_cell.flow;
      due_d = staged_cell.due;
      length_d = staged_cell.length;
      data_d = '0;
      data_d[HeaderCheckInBits-1:0] =
          header_bytes(staged_cell.tag, staged_cell.length, staged_cell.seq, staged_cell.channel);
      data_d[HdrCheckByte*8+:HeaderCheckBits] = staged_cell.check;
      keep_d = '1;
      crc_d = Crc32Init;
      state_d = staged_cell.seed;
    end else if (step) begin
      first_d = 1'b0;
      beat_d  = beat_q + 1'b1;
      last_d  = (beat_q + beat_index_t'(2) == beats_q);
      data_d  = last_d ? last_beat : payload_next;
      keep_d  = last_d ? last_keep : '1;
      crc_d   = crc_next;
      state_d = state_next;
      tail_d  = tail_options[slot_q];
    end else if (accept) begin
      tx_valid_d = 1'b0;
      first_d = 1'b0;
      last_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      first_q <= 1'b0;
      last_q <= 1'b0;
      beat_q <= '0;
      beats_q <= '0;
      slot_q <= '0;
    end else begin
      tx_valid_q <= tx_valid_d;
      first_q <= first_d;
      last_q <= last_d;
      beat_q <= beat_d;
      beats_q <= beats_d;
      slot_q <= slot_d;
    end
  end

  always_ff @(posedge clk_i) begin
    flow_q <= flow_d;
    due_q <= due_d;
    length_q <= length_d;
    data_q <= data_d;
    keep_q <= keep_d;
    crc_q <= crc_d;
    state_q <= state_d;
    tail_q <= tail_d;
  end

  // beats left to present
  // The count is formed for both outcomes of tready, which arrives late from
  // the link, and tready picks one in front of the flops. A staged cell is
  // counted only when it launches in this cycle.
  always_comb begin
    for (int unsigned ready = 0; ready < 2; ready++) begin
      plan_launch[ready] = staged_valid_q && staged_due_ok_q
                        && (!tx_valid_q || (last_q && ready == 1));
      present_beats[ready] = '0;
      if (plan_launch[ready]) begin
        present_beats[ready] = staged_cell.beats;
      end else if (tx_valid_q && !(last_q && ready == 1)) begin
        present_beats[ready] = beats_q - beat_q - beat_index_t'(ready);
      end
    end
  end

  // slip in halves, joined after the flops
  assign slip_now = run_cycle - due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_valid_q <= 1'b0;
      accept_flow_q <= '0;
      slip_q <= '0;
      tx_event_q <= '0;
      free_beats_q <= '0;
    end else begin
      accept_valid_q <= accept && first_q;
      if (accept && first_q) begin
        accept_flow_q <= flow_q;
        {slip_q.carry, slip_q.low} <= {1'b0, run_cycle[CycleHalf-1:0]}
            + {1'b0, ~due_q[CycleHalf-1:0]} + 1'b1;
        slip_q.high_plain <= run_cycle[CycleBits-1:CycleHalf] + ~due_q[CycleBits-1:CycleHalf];
        slip_q.high_carry <= run_cycle[CycleBits-1:CycleHalf] - due_q[CycleBits-1:CycleHalf];
      end
      tx_event_q.cell_valid <= accept && first_q;
      tx_event_q.length <= length_q;
      tx_event_q.dropped <= 1'b0;
      tx_event_q.credit_overflow <= 1'b0;
      free_beats_q <= present_beats[tx_tready_i];
    end
  end

  assign desc_ready_o = !staged_valid_q;
  // The port counts as idle from the cycle its last beat is accepted, so that
  // a resynchronization leaves STOP in that cycle and not one cycle later.
  assign idle_o = !staged_valid_q && (!tx_valid_q || (last_q && tx_tready_i));
  assign tx_tvalid_o = tx_valid_q;
  assign tx_tdata_o = presented;
  assign tx_tkeep_o = keep_q;
  assign tx_tlast_o = last_q;
  assign accept_valid_o = accept_valid_q;
  always_comb begin
    accept_o.flow = accept_flow_q;
    accept_o.slip = cycle_join(slip_q);
  end

  assign tx_event_o   = tx_event_q;
  assign free_beats_o = free_beats_q;

  // stream rules
  `JTG_ASSERT_STATIC(PortInRange, PORT < MaxPorts)
  `JTG_ASSERT(ValidHeldUntilReady, tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o)
  `JTG_ASSERT(BeatHeldUntilReady, tx_tvalid_o && !tx_tready_i |=> $stable(tx_tdata_o[StampLsb-1:0])
                                  && $stable(tx_tkeep_o) && $stable(tx_tlast_o))
  `JTG_ASSERT(PayloadHeldUntilReady, tx_tvalid_o && !tx_tready_i && !first_q |=> $stable(tx_tdata_o
                                                                                            ))
  `JTG_ASSERT(KeepContiguous,
              tx_tvalid_o |-> tx_tkeep_o[0] && ((KeepBits'(tx_tkeep_o + 1'b1) & tx_tkeep_o) == '0))
  `JTG_ASSERT(KeepFullBeforeLast, tx_tvalid_o && !tx_tlast_o |-> &tx_tkeep_o)
  `JTG_ASSERT(LastOnFinalBeat, tx_tvalid_o |-> (tx_tlast_o == (beat_q + 1'b1 == beats_q)))
  `JTG_ASSERT(ZeroPastKeep, tx_tvalid_o |-> (tx_tdata_o & ~keep_to_mask(tx_tkeep_o)) == '0)
  `JTG_ASSERT(OutputKnown, tx_tvalid_o |-> !$isunknown({tx_tdata_o, tx_tkeep_o, tx_tlast_o}))

  // first beat carries the stamp of its own cycle
  `JTG_ASSERT(StampFollowsTime,
              tx_tvalid_o && first_q |-> tx_tdata_o[StampLsb+:StampBits] == {time_i.now + $past
              (tx_corr_i, 2), time_i.epoch})
  `JTG_ASSERT(TimeAheadInStep, time_ahead_i.cycle == time_i.cycle + 1'b1)
  `JTG_ASSERT(LimitBaseInStep, limit_base == run_cycle + cycle_t'(DueLimitLead))
  `JTG_ASSERT(NotBeforeDue, tx_tvalid_o && first_q && running_i |-> !slip_now[CycleBits-1])
  `JTG_ASSERT(FreeBeatsLeft, free_beats_o == (tx_valid_q ? beats_q - beat_q : '0))

  // due test by the sign of the whole difference
`ifndef SYNTHESIS
  cycle_t due_distance;
  logic   due_late;

  assign due_distance = due_limit_q - desc_i.due;
  assign due_late = due_distance[CycleBits-1];
`endif

  `JTG_ASSERT(DueTestBySign, desc_valid_i && running_i |-> due_reached_new == !due_late)

  // descriptor handshake
  `JTG_ASSERT(
      DescriptorLengthLegal,
      fill_q |-> desc_store_i.length >= cell_len_t'(MinCellBytes) && desc_store_i.length <= cell_len_t'(MaxCellBytes) && desc_store_i.length[1:0] == '0)
  `JTG_ASSERT(DescriptorKnown, desc_valid_i |-> !$isunknown(desc_i))
  `JTG_ASSERT(StoreHalfKnown, fill_q |-> !$isunknown(desc_store_i))
  `JTG_ASSERT(LaunchOnlyWhenStaged, launch |-> !load)
  `JTG_ASSERT(NoLoadWhileFilling, fill_q |-> !load && staged_valid_q)
  `JTG_ASSERT(SilentAfterIdle, idle_o |=> !tx_tvalid_o)
  `JTG_ASSERT_KNOWN(ControlKnown, {desc_ready_o, tx_tvalid_o, accept_valid_o, idle_o,
                                   tx_event_o.cell_valid})

endmodule
