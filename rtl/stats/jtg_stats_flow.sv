`include "jtg_assert.svh"

module jtg_stats_flow
  import jtg_pkg::*;
  import jtg_stats_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT),
    localparam int unsigned RowBits = FlowBits - SubBankBits,
    localparam int unsigned Rows = FLOWS_PER_PORT / SubBanks
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // updates
    input  logic                       update_valid_i,
    input  logic        [FlowBits-1:0] update_flow_i,
    input  flow_delta_t                update_delta_i,
    input  logic                       update_post_i,
    output logic                       update_hold_o,
    // clear and initialization
    input  logic                       clear_i,
    output logic                       clear_busy_o,
    output logic                       init_busy_o,
    // snapshot
    input  logic                       snap_start_i,
    input  logic                       snap_settled_i,
    output logic                       snap_busy_o,
    // table reads
    input  logic                       table_valid_i,
    input  logic                       table_snap_i,
    input  logic        [FlowBits-1:0] table_flow_i,
    output logic                       table_grant_o,
    output logic                       table_data_valid_o,
    output flow_stats_t                table_data_o
);

  typedef logic [FlowBits-1:0] flow_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [SubBankBits-1:0] sub_bank_t;

  typedef struct packed {
    logic      valid;
    flow_op_e  kind;
    row_t      row;
    sub_bank_t bank;
    logic      post;
    logic      copy;
  } op_t;

  // ops between a read and the write it must see
  localparam int unsigned ForwardDepth = 4;
  localparam int unsigned SweepWriteStage = 4;
  localparam flow_t LastFlow = flow_t'(FLOWS_PER_PORT - 1);
  localparam row_t LastRow = row_t'(Rows - 1);

  // a pre-boundary update or an initialization still to write
  function automatic logic holds_sweep(logic valid, flow_op_e kind, logic post);
    return valid && ((kind == OpInit) || ((kind == OpUpdate) && !post));
  endfunction

  function automatic logic writes_snapshot(logic valid, flow_op_e kind, logic copy);
    return valid && (copy || (kind == OpInit));
  endfunction

  logic wipe_active_q;
  logic wipe_init_q;
  flow_t wipe_flow_q;
  logic wipe_issue;

  logic epoch_q;
  logic [FLOWS_PER_PORT-1:0] flow_epoch_q;
  sweep_state_e sweep_state_q;
  row_t [SubBanks-1:0] sweep_row_q;
  logic [SubBanks-1:0] sweep_done_q;
  logic [SubBanks-1:0] sweep_active;
  logic [SubBanks-1:0] sweep_touched;
  logic [SubBanks-1:0] sweep_read;
  logic [SubBanks-1:0] sweep_advance;
  logic [SubBanks-1:0] sweep_writing;
  flow_t [SubBanks-1:0] sweep_flow;
  logic [SubBanks-1:0] sweep_first;
  logic sweep_wait;
  logic sweep_held;
  logic copy_in_flight;

  logic slot_claimed;
  logic table_first;
  logic table_wait;
  logic intake_valid;
  flow_t intake_flow;
  flow_delta_t intake_delta;
  logic intake_post;
  logic intake_holds_pre;

  op_t op0;
  logic op0_update;
  logic op0_suppress;

  op_t s1_op_q;
  logic [ForwardDepth:1] s1_ahead_q;
  flow_delta_t s1_delta_q;
  op_t s2_op_q;
  flow_delta_t s2_delta_q;
  stats_low_t s2_old_low_q;
  stats_high_t s2_old_high_q;
  logic s2_hit1_q;
  logic s2_hit2_q;
  op_t s3_op_q;
  stats_low_t s3_result_q;
  stats_carry_t s3_carry_q;
  stats_low_t s3_old_low_q;
  stats_high_t s3_old_high_q;
  logic s3_hit1_q;
  logic [LatencyHighBits-1:0] s3_latency_high_q;
  op_t s4_op_q;
  logic s4_valid_copy_q;
  flow_t s4_flow_copy_q;
  flow_stats_t s4_result_q;
  flow_stats_t s4_old_q;
  flow_stats_t s5_result_q;

  flow_stats_t [SubBanks-1:0] live_read_data;
  flow_stats_t [SubBanks-1:0] snap_read_data;
  logic [SubBanks-1:0] snap_write;
  row_t [SubBanks-1:0] snap_write_row;

  logic table_live_grant;
  logic table_snap_grant;
  logic table_meets_write;
  logic table_read_q;
  logic table_read_snap_q;
  logic table_read_forward_q;
  sub_bank_t table_read_bank_q;

  // reserved slots and displaced updates
  assign table_wait = table_valid_i && !table_snap_i;
  assign sweep_wait = (sweep_state_q == SweepRun) && !(&sweep_done_q);

  jtg_stats_intake #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_valid_i(update_valid_i),
      .update_flow_i (update_flow_i),
      .update_delta_i(update_delta_i),
      .update_post_i (update_post_i),
      .update_hold_o (update_hold_o),
      .epoch_i       (epoch_q),
      .table_wait_i  (table_wait),
      .sweep_wait_i  (sweep_wait),
      .wipe_wait_i   (wipe_active_q),
      .slot_claimed_o(slot_claimed),
      .table_first_o (table_first),
      .op_valid_o    (intake_valid),
      .op_flow_o     (intake_flow),
      .op_delta_o    (intake_delta),
      .op_post_o     (intake_post),
      .holds_pre_o   (intake_holds_pre)
  );

  // wipe sequencer, the initialization after reset and then each clear
  assign wipe_issue = wipe_active_q && !intake_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_active_q <= 1'b1;
      wipe_init_q   <= 1'b1;
      wipe_flow_q   <= '0;
    end else if (clear_i && !wipe_init_q) begin
      wipe_active_q <= 1'b1;
      wipe_flow_q   <= '0;
    end else if (wipe_issue) begin
      wipe_flow_q <= wipe_flow_q + 1'b1;
      if (wipe_flow_q == LastFlow) begin
        wipe_active_q <= 1'b0;
        wipe_init_q   <= 1'b0;
      end
    end
  end

  // Stage 0, issue and snapshot epoch. A flow's epoch bit is set from stage 1
  // to keep the boundary compare of an arriving update off the 512 enables, so
  // stage 0 and the sweep also take the mark that stage 1 sets in this cycle.
  // Right after the bank's bit flips, the mark in stage 1 is from before the
  // flip and is dropped, since its flow's bit already holds the old epoch.
  logic epoch_flip_q;
  logic s1_marks;
  logic marked_ahead;

  assign s1_marks = s1_op_q.valid && s1_op_q.post && !epoch_flip_q;

  always_comb begin
    op0.valid = intake_valid || wipe_active_q;
    op0.kind = intake_valid ? OpUpdate : (wipe_init_q ? OpInit : OpClear);
    {op0.row, op0.bank} = intake_valid ? intake_flow : wipe_flow_q;
    op0.post = intake_valid && intake_post;
    marked_ahead = s1_marks && ({s1_op_q.row, s1_op_q.bank} == {op0.row, op0.bank});
    op0.copy = op0.valid && op0.post && (flow_epoch_q[{op0.row, op0.bank}] != epoch_q) &&
        !marked_ahead;
  end

  // a wipe step writes the initial counters and reads no row
  assign op0_update   = intake_valid;

  // the op four ahead writes this row now, so its result is forwarded instead.
  // The compares use a copy of its flow because the original drives every
  // macro's write address.
  assign op0_suppress = s4_valid_copy_q && (s4_flow_copy_q == {op0.row, op0.bank});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= 1'b0;
      epoch_flip_q <= 1'b0;
      flow_epoch_q <= '0;
    end else begin
      epoch_flip_q <= snap_start_i;
      if (snap_start_i) begin
        epoch_q <= !epoch_q;
      end
      if (s1_marks) begin
        flow_epoch_q[{s1_op_q.row, s1_op_q.bank}] <= epoch_q;
      end
      for (int bank = 0; bank < SubBanks; bank++) begin
        if (sweep_read[bank]) begin
          flow_epoch_q[sweep_flow[bank]] <= epoch_q;
        end
      end
    end
  end

  // stage 1, forward the results not yet written, with selects found a stage
  // early because each one steers 432 bits
  logic [ForwardDepth:1] ahead;

  assign ahead[1] = s1_op_q.valid && ({s1_op_q.row, s1_op_q.bank} == {op0.row, op0.bank});
  assign ahead[2] = s2_op_q.valid && ({s2_op_q.row, s2_op_q.bank} == {op0.row, op0.bank});
  assign ahead[3] = s3_op_q.valid && ({s3_op_q.row, s3_op_q.bank} == {op0.row, op0.bank});
  assign ahead[4] = op0_suppress;

  logic hit1;
  logic hit2;
  logic hit3;
  logic hit4;
  flow_stats_t ram_old;
  stats_low_t old_low_pre;
  stats_high_t old_high_pre;

  assign ram_old = live_read_data[s1_op_q.bank];
  assign hit1 = s1_ahead_q[1];
  assign hit2 = s1_ahead_q[2];
  assign hit3 = s1_ahead_q[3];
  assign hit4 = s1_ahead_q[4];

  always_comb begin
    if (hit2) begin
      old_low_pre = s3_result_q;
    end else if (hit3) begin
      old_low_pre = s4_result_q.low;
    end else if (hit4) begin
      old_low_pre = s5_result_q.low;
    end else begin
      old_low_pre = ram_old.low;
    end

    // the high words of the op two ahead are not ready yet, stage 2 takes them
    if (hit3) begin
      old_high_pre = s4_result_q.high;
    end else if (hit4) begin
      old_high_pre = s5_result_q.high;
    end else begin
      old_high_pre = ram_old.high;
    end
  end

  // stage 2, low words, narrow counters and latency extremes
  stats_low_t old_low;
  stats_high_t old_high_mid;
  stats_low_t result_low;
  stats_carry_t result_carry;
  logic [LowBits-1:0] latency_low;

  assign old_low = s2_hit1_q ? s3_result_q : s2_old_low_q;
  assign old_high_mid = s2_hit2_q ? s4_result_q.high : s2_old_high_q;
  assign latency_low = s2_delta_q.latency_valid ? s2_delta_q.latency[LowBits-1:0] : '0;

  always_comb begin
    result_low   = FlowStatsInit.low;
    result_carry = '0;
    if (s2_op_q.kind == OpUpdate) begin
      {result_carry.cells, result_low.cells} = {1'b0, old_low.cells} + (LowBits + 1)'(1);
      {result_carry.bytes, result_low.bytes} =
          {1'b0, old_low.bytes} + (LowBits + 1)'(s2_delta_q.length);
      {result_carry.latency_sum, result_low.latency_sum} =
          {1'b0, old_low.latency_sum} + {1'b0, latency_low};
      result_low.lost = saturating_add(old_low.lost, s2_delta_q.lost);
      result_low.duplicated =
          saturating_add(old_low.duplicated, EventCountBits'(s2_delta_q.duplicated));
      result_low.reordered =
          saturating_add(old_low.reordered, EventCountBits'(s2_delta_q.reordered));
      result_low.beyond = saturating_add(old_low.beyond, EventCountBits'(s2_delta_q.beyond));
      result_low.misdelivered =
          saturating_add(old_low.misdelivered, EventCountBits'(s2_delta_q.misdelivered));
      result_low.bit_errors =
          saturating_add(old_low.bit_errors, EventCountBits'(s2_delta_q.bit_errors));
      result_low.latency_min = old_low.latency_min;
      result_low.latency_max = old_low.latency_max;
      if (s2_delta_q.latency_valid && (s2_delta_q.latency < old_low.latency_min)) begin
        result_low.latency_min = s2_delta_q.latency;
      end
      if (s2_delta_q.latency_valid && (s2_delta_q.latency > old_low.latency_max)) begin
        result_low.latency_max = s2_delta_q.latency;
      end
    end
  end

  // stage 3, high words from the registered carries
  stats_high_t old_high;
  stats_high_t result_high;

  assign old_high = s3_hit1_q ? s4_result_q.high : s3_old_high_q;

  always_comb begin
    result_high = FlowStatsInit.high;
    if (s3_op_q.kind == OpUpdate) begin
      result_high.cells = old_high.cells + CellHighBits'(s3_carry_q.cells);
      result_high.bytes = old_high.bytes + ByteHighBits'(s3_carry_q.bytes);
      result_high.latency_sum = old_high.latency_sum + SumHighBits'(s3_latency_high_q) +
          SumHighBits'(s3_carry_q.latency_sum);
    end
  end

  // pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_op_q    <= '0;
      s1_ahead_q <= '0;
      s2_op_q    <= '0;
      s3_op_q    <= '0;
      s4_op_q    <= '0;
      s4_valid_copy_q <= 1'b0;
      s4_flow_copy_q <= '0;
      s2_hit1_q  <= 1'b0;
      s2_hit2_q  <= 1'b0;
      s3_hit1_q  <= 1'b0;
    end else begin
      s1_op_q    <= op0;
      s1_ahead_q <= ahead;
      s2_op_q    <= s1_op_q;
      s3_op_q    <= s2_op_q;
      s4_op_q    <= s3_op_q;
      s4_valid_copy_q <= s3_op_q.valid;
      s4_flow_copy_q <= {s3_op_q.row, s3_op_q.bank};
      s2_hit1_q  <= hit1;
      s2_hit2_q  <= hit2;
      s3_hit1_q  <= s2_hit1_q;
    end
  end

  // pipeline data
  always_ff @(posedge clk_i) begin
    s1_delta_q        <= intake_delta;
    s2_delta_q        <= s1_delta_q;
    s2_old_low_q      <= old_low_pre;
    s2_old_high_q     <= old_high_pre;
    s3_result_q       <= result_low;
    s3_carry_q        <= result_carry;
    s3_old_low_q      <= old_low;
    s3_old_high_q     <= old_high_mid;
    s3_latency_high_q <= s2_delta_q.latency_valid ? s2_delta_q.latency[LatencyBits-1:LowBits] : '0;
    s4_result_q       <= {result_high, s3_result_q};
    s4_old_q          <= {old_high, s3_old_low_q};
    s5_result_q       <= s4_result_q;
  end

  // snapshot sweep
  logic [ForwardDepth:0] stage_holds;

  assign stage_holds[0] = holds_sweep(op0.valid, op0.kind, op0.post);
  assign stage_holds[1] = holds_sweep(s1_op_q.valid, s1_op_q.kind, s1_op_q.post);
  assign stage_holds[2] = holds_sweep(s2_op_q.valid, s2_op_q.kind, s2_op_q.post);
  assign stage_holds[3] = holds_sweep(s3_op_q.valid, s3_op_q.kind, s3_op_q.post);
  assign stage_holds[4] = holds_sweep(s4_op_q.valid, s4_op_q.kind, s4_op_q.post);
  assign sweep_held = wipe_init_q || (|stage_holds) || intake_holds_pre;
  assign copy_in_flight = s1_op_q.copy || s2_op_q.copy || s3_op_q.copy || s4_op_q.copy ||
      (|sweep_writing);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_state_q <= SweepIdle;
    end else begin
      unique case (sweep_state_q)
        SweepIdle: begin
          if (snap_start_i) begin
            sweep_state_q <= SweepWait;
          end
        end
        SweepWait: begin
          if (snap_settled_i && !sweep_held) begin
            sweep_state_q <= SweepRun;
          end
        end
        SweepRun: begin
          if ((&sweep_done_q) && !copy_in_flight) begin
            sweep_state_q <= SweepIdle;
          end
        end
        default: sweep_state_q <= SweepIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_row_q  <= '0;
      sweep_done_q <= '0;
    end else begin
      for (int bank = 0; bank < SubBanks; bank++) begin
        if (snap_start_i) begin
          sweep_row_q[bank]  <= '0;
          sweep_done_q[bank] <= 1'b0;
        end else if (sweep_advance[bank]) begin
          if (sweep_row_q[bank] == LastRow) begin
            sweep_done_q[bank] <= 1'b1;
          end else begin
            sweep_row_q[bank] <= sweep_row_q[bank] + 1'b1;
          end
        end
      end
    end
  end

  // A live table read takes a cycle whose read port is free. In a claimed
  // slot the sweep goes first, except in the table's own slot of every fourth
  // frame. A read of the row that stage 4 writes is still granted, and returns
  // the stage 4 result in place of the RAM data.
  sub_bank_t table_bank;
  row_t table_row;

  assign {table_row, table_bank} = table_flow_i;
  assign sweep_first = (slot_claimed && !table_first) ? sweep_active : '0;
  assign table_live_grant = table_valid_i && !table_snap_i &&
      !(op0_update && (op0.bank == table_bank)) && !sweep_first[table_bank];
  assign table_meets_write = s4_valid_copy_q && (s4_flow_copy_q == table_flow_i);
  assign table_snap_grant = table_valid_i && table_snap_i &&
      !(snap_write[table_bank] && (snap_write_row[table_bank] == table_row));
  assign table_grant_o = table_live_grant || table_snap_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_q         <= 1'b0;
      table_read_snap_q    <= 1'b0;
      table_read_forward_q <= 1'b0;
      table_read_bank_q    <= '0;
    end else begin
      table_read_q         <= table_grant_o;
      table_read_snap_q    <= table_snap_i;
      table_read_forward_q <= table_live_grant && table_meets_write;
      table_read_bank_q    <= table_bank;
    end
  end

  assign table_data_valid_o = table_read_q;
  always_comb begin
    if (table_read_snap_q) begin
      table_data_o = snap_read_data[table_read_bank_q];
    end else if (table_read_forward_q) begin
      table_data_o = s5_result_q;
    end else begin
      table_data_o = live_read_data[table_read_bank_q];
    end
  end

  // sub-banks
  logic s4_snap_write;

  assign s4_snap_write = writes_snapshot(s4_op_q.valid, s4_op_q.kind, s4_op_q.copy);

  for (genvar bank = 0; bank < SubBanks; bank++) begin : g_sub_bank
    logic op_here;
    logic table_here;
    logic collision;
    logic copy_write_now;
    logic live_read;
    row_t live_read_row;
    logic live_write;
    logic [SweepWriteStage:1] sweep_stage_q;
    row_t [SweepWriteStage:1] sweep_stage_row_q;
    flow_stats_t [SweepWriteStage-1:1] sweep_data_q;
    flow_stats_t snap_write_data;

    assign sweep_flow[bank] = {sweep_row_q[bank], SubBankBits'(bank)};
    assign sweep_touched[bank] = (flow_epoch_q[sweep_flow[bank]] == epoch_q) ||
        (s1_marks && ({s1_op_q.row, s1_op_q.bank} == sweep_flow[bank]));
    assign sweep_active[bank] = (sweep_state_q == SweepRun) && !sweep_done_q[bank];

    // port users, an update first, then a table read, then the sweep
    assign op_here = op0_update && (op0.bank == SubBankBits'(bank));
    assign table_here = table_live_grant && (table_bank == SubBankBits'(bank));
    assign collision = s4_valid_copy_q && (s4_flow_copy_q == sweep_flow[bank]);

    assign sweep_read[bank] = sweep_active[bank] && !sweep_touched[bank] && !op_here &&
        !table_here && !collision;
    assign sweep_advance[bank] = sweep_active[bank] && (sweep_touched[bank] || sweep_read[bank]);

    assign live_read = (op_here && !op0_suppress) || (table_here && !table_meets_write) ||
        sweep_read[bank];
    always_comb begin
      if (op_here) begin
        live_read_row = op0.row;
      end else if (table_here) begin
        live_read_row = table_row;
      end else begin
        live_read_row = sweep_row_q[bank];
      end
    end
    assign live_write = s4_op_q.valid && (s4_op_q.bank == SubBankBits'(bank));

    jtg_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH($bits(flow_stats_t))
    ) u_live (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (live_read),
        .read_addr_i (live_read_row),
        .read_data_o (live_read_data[bank]),
        .write_i     (live_write),
        .write_addr_i(s4_op_q.row),
        .write_data_i(s4_result_q)
    );

    // The sweep writes its row in stage 4 of its read cycle. The op of that
    // cycle is in another sub-bank, so no first-touch copy is due here then.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sweep_stage_q <= '0;
      end else begin
        sweep_stage_q <= {sweep_stage_q[SweepWriteStage-1:1], sweep_read[bank]};
      end
    end

    always_ff @(posedge clk_i) begin
      sweep_stage_row_q <= {sweep_stage_row_q[SweepWriteStage-1:1], sweep_row_q[bank]};
      sweep_data_q <= {sweep_data_q[SweepWriteStage-2:1], live_read_data[bank]};
    end

    assign sweep_writing[bank] = |sweep_stage_q;

    // snapshot copy, from a first touch or from the sweep
    assign copy_write_now = s4_snap_write && (s4_op_q.bank == SubBankBits'(bank));
    assign snap_write[bank] = copy_write_now || sweep_stage_q[SweepWriteStage];
    assign snap_write_row[bank] = copy_write_now ? s4_op_q.row : sweep_stage_row_q[SweepWriteStage];
    always_comb begin
      if (!copy_write_now) begin
        snap_write_data = sweep_data_q[SweepWriteStage-1];
      end else if (s4_op_q.kind == OpInit) begin
        snap_write_data = FlowStatsInit;
      end else begin
        snap_write_data = s4_old_q;
      end
    end

    jtg_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH($bits(flow_stats_t))
    ) u_snap (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (table_snap_grant && (table_bank == SubBankBits'(bank))),
        .read_addr_i (table_row),
        .read_data_o (snap_read_data[bank]),
        .write_i     (snap_write[bank]),
        .write_addr_i(snap_write_row[bank]),
        .write_data_i(snap_write_data)
    );

    // one user per port and cycle
    `JTG_ASSERT(OneLiveReader, $onehot0({op_here, table_here, sweep_read[bank]}))
    `JTG_ASSERT(OneSnapWriter, !(copy_write_now && sweep_stage_q[SweepWriteStage]))
  end

  // status
  op_t [ForwardDepth:1] in_flight;
  logic clear_in_flight;
  logic init_in_flight;

  assign in_flight = {s4_op_q, s3_op_q, s2_op_q, s1_op_q};

  always_comb begin
    clear_in_flight = 1'b0;
    init_in_flight  = 1'b0;
    for (int stage = 1; stage <= ForwardDepth; stage++) begin
      clear_in_flight |= in_flight[stage].valid && (in_flight[stage].kind == OpClear);
      init_in_flight |= in_flight[stage].valid && (in_flight[stage].kind == OpInit);
    end
  end

  assign clear_busy_o = (wipe_active_q && !wipe_init_q) || clear_in_flight;
  assign init_busy_o  = wipe_init_q || init_in_flight;
  assign snap_busy_o  = (sweep_state_q != SweepIdle);

  // invariants
  `JTG_ASSERT_STATIC(FlowsSplitEvenly,
                     (FLOWS_PER_PORT % SubBanks) == 0 && FLOWS_PER_PORT >= 2 * SubBanks)
  `JTG_ASSERT(StartOnlyWhenIdle, snap_start_i |-> sweep_state_q == SweepIdle)
  `JTG_ASSERT(EpochsAgreeWhenIdle,
              sweep_state_q == SweepIdle |-> flow_epoch_q == {FLOWS_PER_PORT{epoch_q}})
  `JTG_ASSERT(InitBeforeTraffic, update_valid_i |-> !wipe_init_q)
  `JTG_ASSERT(NoClearDuringSnapshot, wipe_active_q && !wipe_init_q |-> sweep_state_q == SweepIdle)
  `JTG_ASSERT(TableReadIdleDuringInit, table_valid_i |-> !init_busy_o)
  `JTG_ASSERT(SweepRowsKnown, sweep_state_q == SweepRun |-> !$isunknown(sweep_row_q))
  `JTG_ASSERT_KNOWN(UpdateKnown, update_valid_i)
  `JTG_ASSERT(UpdateFlowKnown, update_valid_i |-> !$isunknown(update_flow_i))

  // saturating counters never fall on an update
  logic update_at_stage2;

  assign update_at_stage2 = s2_op_q.valid && (s2_op_q.kind == OpUpdate);

  `JTG_ASSERT(LostSaturates, update_at_stage2 |-> result_low.lost >= old_low.lost)
  `JTG_ASSERT(BitErrorsSaturate, update_at_stage2 |-> result_low.bit_errors >= old_low.bit_errors)
  `JTG_ASSERT(DuplicatedSaturates, update_at_stage2 |-> result_low.duplicated >= old_low.duplicated)
  `JTG_ASSERT(ReorderedSaturates, update_at_stage2 |-> result_low.reordered >= old_low.reordered)
  `JTG_ASSERT(BeyondSaturates, update_at_stage2 |-> result_low.beyond >= old_low.beyond)
  `JTG_ASSERT(MisdeliveredSaturates,
              update_at_stage2 |-> result_low.misdelivered >= old_low.misdelivered)

`ifndef SYNTHESIS
  // forwarding distances
  ForwardOneAhead :
  cover property (@(posedge clk_i) s1_op_q.valid && hit1);
  ForwardTwoAhead :
  cover property (@(posedge clk_i) s1_op_q.valid && hit2 && !hit1);
  ForwardThreeAhead :
  cover property (@(posedge clk_i) s1_op_q.valid && hit3 && !hit1 && !hit2);
  ForwardFourAhead :
  cover property (@(posedge clk_i) s1_op_q.valid && hit4 && !hit1 && !hit2 && !hit3);
  CopyAfterForward :
  cover property (@(posedge clk_i) s1_op_q.copy && (hit1 || hit2));
`endif

endmodule
