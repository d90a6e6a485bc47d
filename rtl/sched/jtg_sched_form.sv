`include "jtg_assert.svh"

module jtg_sched_form
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            sweep_i,
    input  logic        [     FlowBits-1:0] sweep_flow_i,
    input  logic                            running_i,
    input  logic                            flush_i,
    // commit of this cycle
    input  logic                            choose_i,
    input  logic        [     FlowBits-1:0] choose_flow_i,
    input  cycle_t                          choose_due_i,
    input  logic        [BeatCountBits-1:0] free_beats_i,
    output logic                            stale_o,
    output logic                            enabled_o,
    // successor of the committed cell, for the order stage
    output delta_t                          successor_delta_o,
    output logic                            successor_paced_o,
    output cycle_t                          paced_due_o,
    // enable waiting for its formation slot
    output cycle_t                          enable_base_o,
    output logic        [             17:0] enable_offset_o,
    // cell in F1, placed in the next cycle
    output logic                            forming_o,
    output logic                            forming_drop_o,
    output logic        [     FlowBits-1:0] forming_flow_o,
    output channel_t                        forming_channel_o,
    output cycle_t                          forming_due_o,
    // run start placement of every flow
    input  logic                            start_i,
    output logic                            start_busy_o,
    // active profile of the flow being formed
    output logic                            profile_read_o,
    output logic        [  ProfileBits-1:0] profile_index_o,
    input  logic        [   GapIntBits-1:0] profile_spread_i,
    input  profile_t                        profile_i,
    // cell store write at the end of F1
    output logic                            store_write_o,
    output logic        [     FlowBits-1:0] store_flow_o,
    output cell_info_t                      store_info_o,
    // formed cell, placed in this cycle
    output logic                            place_o,
    output logic                            place_wheel_o,
    output logic                            place_hold_o,
    output logic                            place_view_o,
    output logic        [     FlowBits-1:0] place_flow_o,
    output channel_t                        place_channel_o,
    output cycle_t                          place_due_o,
    // transmit flow table
    input  logic                            table_i,
    input  logic                            table_write_i,
    input  logic        [     FlowBits-1:0] table_flow_i,
    input  flow_setup_t                     table_setup_i,
    output logic                            table_done_o,
    output logic        [TableDataBits-1:0] table_data_o,
    output logic                            zero_slip_o,
    output logic        [     FlowBits-1:0] zero_slip_flow_o
);

  localparam int unsigned WordBits = AxilDataBits;
  // per-flow bits, read with the committed flow
  logic [FLOWS_PER_PORT-1:0] enable_q;
  logic [FLOWS_PER_PORT-1:0] linked_q;
  logic [FLOWS_PER_PORT-1:0] stale_q;
  logic [FLOWS_PER_PORT-1:0] given_back_q;

  // flow and ideal RAMs
  logic flow_read;
  logic [FlowBits-1:0] flow_read_addr;
  flow_word_t flow_read_data;
  logic flow_write;
  logic [FlowBits-1:0] flow_write_addr;
  flow_word_t flow_write_data;
  ideal_word_t ideal_read_data;
  logic ideal_write;
  logic [FlowBits-1:0] ideal_write_addr;
  ideal_word_t ideal_write_data;

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH($bits(flow_word_t)),
      .COLLISION_OK(1'b1)
  ) u_flow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (flow_read),
      .read_addr_i (flow_read_addr),
      .read_data_o (flow_read_data),
      .write_i     (flow_write),
      .write_addr_i(flow_write_addr),
      .write_data_i(flow_write_data)
  );

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH($bits(ideal_word_t)),
      .COLLISION_OK(1'b1)
  ) u_ideal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (flow_read),
      .read_addr_i (flow_read_addr),
      .read_data_o (ideal_read_data),
      .write_i     (ideal_write),
      .write_addr_i(ideal_write_addr),
      .write_data_i(ideal_write_data)
  );

  // table operation state
  logic table_pending_q;
  logic table_write_q;
  logic [FlowBits-1:0] table_flow_q;
  flow_setup_t table_setup_q;
  flow_word_t table_word;
  logic enable_pending_q;
  logic [FlowBits-1:0] enable_flow_q;
  cycle_t enable_base;
  cycle_t enable_base_q;
  logic [17:0] enable_offset_q;
  logic f2_valid_q;
  logic table_write_go;
  logic table_read_go;
  logic table_hits_choice;
  logic [FlowBits-1:0] f0_flow;
  logic table_hits_f0;

  // run cycle at the placement delay, taken by an enable as its first due's base
  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(PlacementDelay))
  ) u_enable_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(enable_base)
  );

  // a write to the committed flow or to the flow of the formation slot
  assign table_hits_choice = table_write_go && table_flow_q == choose_flow_i;
  assign table_hits_f0 = table_write_go && table_flow_q == f0_flow;

  // stale and enable of the commit, forwarded from a write in this cycle
  assign stale_o = stale_q[choose_flow_i] || (table_hits_choice && linked_q[choose_flow_i]);
  assign enabled_o = table_hits_choice ? table_setup_q.enable : enable_q[choose_flow_i];

  // start sequencer, one read ahead of its formation slot
  logic start_busy_q;
  logic [FlowBits-1:0] start_flow_q;
  logic start_read_q;
  logic [FlowBits-1:0] start_read_flow_q;

  // formation slot: the commit, then run start, then enabling; software reads take free cycles
  form_mode_e f0_mode;
  logic f0_valid;
  logic f0_enabled;
  logic start_go;
  logic start_read;
  logic enable_go;

  always_comb begin
    f0_valid  = 1'b0;
    f0_mode   = FormNext;
    f0_flow   = choose_flow_i;
    start_go  = 1'b0;
    enable_go = 1'b0;
    if (choose_i) begin
      f0_valid = 1'b1;
      f0_mode  = stale_o ? FormDrop : FormNext;
    end else if (start_read_q) begin
      f0_valid = 1'b1;
      f0_mode  = FormStart;
      f0_flow  = start_read_flow_q;
      start_go = 1'b1;
    end else if (enable_pending_q && !start_busy_q) begin
      f0_valid  = 1'b1;
      f0_mode   = FormEnable;
      f0_flow   = enable_flow_q;
      enable_go = 1'b1;
    end
  end

  assign f0_enabled = table_hits_f0 ? table_setup_q.enable : enable_q[f0_flow];

  // The start reads every cycle while busy, so flow f is formed in cycle n + 2 + f whatever
  // the writes do. Its own formation slot needs no read, the word was read a cycle before.
  logic f0_read;

  assign f0_read = f0_valid && f0_mode != FormStart;
  assign start_read = start_busy_q;
  assign table_read_go = table_pending_q && !table_write_q && !sweep_i && !f0_read && !start_busy_q;
  assign flow_read = f0_read || start_read || table_read_go;

  always_comb begin
    flow_read_addr = f0_flow;
    if (start_read) begin
      flow_read_addr = start_flow_q;
    end else if (table_read_go) begin
      flow_read_addr = table_flow_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_busy_q <= 1'b0;
      start_flow_q <= '0;
      start_read_q <= 1'b0;
    end else if (start_i) begin
      start_busy_q <= 1'b1;
      start_flow_q <= '0;
      start_read_q <= 1'b0;
    end else if (flush_i) begin
      start_busy_q <= 1'b0;
      start_read_q <= 1'b0;
    end else begin
      start_read_q <= start_read;
      if (start_read) begin
        start_flow_q <= start_flow_q + 1'b1;
        if (start_flow_q == FlowBits'(FLOWS_PER_PORT - 1)) begin
          start_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    start_read_flow_q <= start_flow_q;
  end

  assign start_busy_o = start_busy_q || start_read_q;

  // RAM data of the cycle after a read, forwarded from a write in the read cycle or in this one
  logic [FlowBits-1:0] read_flow_q;
  logic flow_collided_q;
  flow_word_t flow_collided_data_q;
  logic ideal_collided_q;
  ideal_word_t ideal_collided_data_q;
  flow_word_t start_word;

  always_ff @(posedge clk_i) begin
    read_flow_q           <= flow_read_addr;
    flow_collided_q       <= flow_write && flow_write_addr == flow_read_addr;
    flow_collided_data_q  <= flow_write_data;
    ideal_collided_q      <= ideal_write && ideal_write_addr == flow_read_addr;
    ideal_collided_data_q <= ideal_write_data;
  end

  always_comb begin
    if (table_write_go && table_flow_q == read_flow_q) start_word = table_word;
    else if (flow_collided_q) start_word = flow_collided_data_q;
    else start_word = flow_read_data;
  end

  // commit-cycle reads of the formation fields, and the due of the cell formed now
  delta_t f0_delta;
  logic f0_paced;
  cycle_t f0_paced_due;
  cycle_t f0_due;
  channel_t f0_channel;
  logic [ProfileBits-1:0] f0_profile;
  spread_part_t f0_part_low;
  spread_part_t f0_part_high;
  form_fields_t f1_fields;
  logic f1_valid_q;
  logic [FlowBits-1:0] f1_flow_q;

  jtg_sched_fields #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_fields (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_i        (sweep_i),
      .sweep_flow_i   (sweep_flow_i),
      .start_i        (start_i),
      .free_beats_i   (free_beats_i),
      .flow_i         (f0_flow),
      .mode_i         (f0_mode),
      .commit_due_i   (choose_due_i),
      .start_seed_i   (start_word.setup.seed),
      .start_channel_i(start_word.setup.channel),
      .table_write_i  (table_write_go),
      .table_flow_i   (table_flow_q),
      .table_seed_i   (table_setup_q.seed),
      .table_channel_i(table_setup_q.channel),
      .table_profile_i(table_setup_q.profile),
      .write_i        (f1_valid_q),
      .write_flow_i   (f1_flow_q),
      .write_fields_i (f1_fields),
      .spread_i       (profile_spread_i),
      .delta_o        (f0_delta),
      .paced_o        (f0_paced),
      .paced_due_o    (f0_paced_due),
      .due_o          (f0_due),
      .channel_o      (f0_channel),
      .profile_o      (f0_profile),
      .part_low_o     (f0_part_low),
      .part_high_o    (f0_part_high)
  );

  assign enable_base_o     = enable_base_q;
  assign enable_offset_o   = enable_offset_q;
  assign successor_delta_o = f0_delta;
  assign successor_paced_o = f0_paced;
  assign paced_due_o       = f0_paced_due;
  assign profile_read_o    = f0_valid;
  assign profile_index_o   = f0_profile;

  // F1: gap, delta and the successor's fields
  form_mode_e f1_mode_q;
  cycle_t f1_due_q;
  logic f1_paced_q;
  cycle_t f1_enable_due_q;
  channel_t f1_channel_q;
  spread_part_t f1_part_low_q;
  spread_part_t f1_part_high_q;
  flow_word_t f1_start_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f0_valid && (f0_mode == FormNext || f0_enabled) && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    f1_mode_q       <= f0_mode;
    f1_flow_q       <= f0_flow;
    f1_due_q        <= f0_due;
    f1_paced_q      <= f0_paced && f0_mode == FormNext;
    f1_enable_due_q <= enable_base_q + cycle_t'(enable_offset_q);
    f1_channel_q    <= f0_channel;
    f1_part_low_q   <= f0_part_low;
    f1_part_high_q  <= f0_part_high;
    f1_start_word_q <= start_word;
  end

  flow_word_t  f1_flow_word;
  ideal_word_t f1_ideal_word;

  // Only a write of the read cycle is forwarded. The write-back of F2 is never to the flow in
  // F1, and a table write in F1 kills the formation instead.
  always_comb begin
    if (f1_mode_q == FormStart) f1_flow_word = f1_start_word_q;
    else if (flow_collided_q) f1_flow_word = flow_collided_data_q;
    else f1_flow_word = flow_read_data;
    f1_ideal_word = ideal_collided_q ? ideal_collided_data_q : ideal_read_data;
  end

  // ideal time and due of the cell formed now
  flow_setup_t f1_setup;
  flow_state_t f1_state;
  logic f1_restart;
  ideal_t f1_ideal;
  cycle_t f1_due;
  logic f1_given_back;
  seq_t f1_seq;
  seq_t f1_next_seq;

  assign f1_setup = f1_flow_word.setup;
  assign f1_state = f1_flow_word.state;
  assign f1_restart = f1_mode_q != FormNext;

  // a number given back at the last stop is used again
  assign f1_given_back = given_back_q[f1_flow_q];
  assign f1_seq = f1_given_back ? f1_state.next_seq - 1'b1 : f1_state.next_seq;
  assign f1_next_seq = f1_given_back ? f1_state.next_seq : f1_state.next_seq + 1'b1;

  always_comb begin
    unique case (f1_mode_q)
      FormNext: begin
        f1_ideal = f1_paced_q ? {f1_due_q, FracBits'(0)} : f1_ideal_word.successor;
        f1_due   = f1_due_q;
      end
      FormDrop: begin
        f1_ideal = f1_ideal_word.current;
        f1_due   = f1_due_q;
      end
      FormStart: begin
        f1_ideal = {cycle_t'(f1_setup.offset), FracBits'(0)};
        f1_due   = cycle_t'(f1_setup.offset);
      end
      default: begin
        f1_ideal = {f1_enable_due_q, FracBits'(0)};
        f1_due   = f1_enable_due_q;
      end
    endcase
  end

  // gap, delta and profile state of the cell formed now
  logic [31:0] f1_xorshift;
  logic [15:0] f1_next_position;
  gap_sum_t f1_ramp_sum;
  gap_t f1_gap;
  delta_t f1_delta;

  jtg_sched_gap u_gap (
      .profile_i  (profile_i),
      .restart_i  (f1_restart),
      .state_i    (f1_state),
      .seed_i     (f1_setup.seed),
      .fraction_i (f1_ideal[FracBits-1:0]),
      .part_low_i (f1_part_low_q),
      .part_high_i(f1_part_high_q),
      .gap_o      (f1_gap),
      .delta_o    (f1_delta),
      .ramp_sum_o (f1_ramp_sum),
      .xorshift_o (f1_xorshift),
      .position_o (f1_next_position)
  );

  // successor fields to the cell store
  cell_info_t f1_info;

  always_comb begin
    f1_info.tag    = f1_setup.tag;
    f1_info.length = clamp_length(profile_i.length);
    f1_info.seq    = f1_seq;
  end

  assign forming_o         = f1_valid_q && f1_mode_q != FormStart;
  assign forming_drop_o    = f1_mode_q == FormDrop;
  assign forming_flow_o    = f1_flow_q;
  assign forming_channel_o = f1_channel_q;
  assign forming_due_o     = f1_due;

  assign store_write_o     = f1_valid_q && !flush_i;
  assign store_flow_o      = f1_flow_q;
  assign store_info_o      = f1_info;

  // formation fields of the new cell, unless a table write to the flow takes them
  always_comb begin
    f1_fields.delta   = f1_delta;
    f1_fields.half    = next_half(f1_xorshift);
    f1_fields.beats   = cell_beats(f1_info.length);
    f1_fields.paced   = profile_i.kind == ProfilePaced;
    f1_fields.channel = (f1_mode_q == FormStart) ? f1_setup.channel : f1_channel_q;
  end

  // F2: placement, ramp clamp, ideal times and the write-back
  logic f2_start_q;
  logic [FlowBits-1:0] f2_flow_q;
  channel_t f2_channel_q;
  cycle_t f2_due_q;
  flow_word_t f2_flow_word_q;
  ideal_t f2_ideal_q;
  logic [IdealBits-GapBits-1:0] f2_ideal_upper_q;
  gap_t f2_gap_q;
  gap_sum_t f2_ramp_sum_q;
  gap_t f2_ramp_limit_q;
  logic f2_ramp_falling_q;
  logic f2_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    f2_start_q                          <= f1_mode_q == FormStart;
    f2_flow_q                           <= f1_flow_q;
    f2_channel_q                        <= f1_fields.channel;
    f2_due_q                            <= f1_due;
    f2_flow_word_q.setup                <= f1_setup;
    f2_flow_word_q.state.ramp_restart   <= profile_i.kind != ProfileRamp;
    f2_flow_word_q.state.next_seq       <= f1_next_seq;
    f2_flow_word_q.state.burst_position <= f1_next_position;
    f2_flow_word_q.state.ramp_gap       <= '0;
    f2_flow_word_q.state.xorshift       <= f1_xorshift;
    f2_ideal_q                          <= f1_ideal;
    f2_ideal_upper_q                    <= f1_ideal[IdealBits-1:GapBits] + 1'b1;
    f2_gap_q                            <= f1_gap;
    f2_ramp_sum_q                       <= f1_ramp_sum;
    f2_ramp_limit_q                     <= profile_i.gap_b;
    f2_ramp_falling_q                   <= profile_i.step[GapBits-1];
    f2_kill_q                           <= table_write_go && table_flow_q == f1_flow_q;
  end

  // Far cells go to the wheel and near ones to the holding set, a first cell of the run start
  // always to the wheel. Nothing is placed while the flush runs.
  cycle_t place_horizon;
  logic   place_far;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(PlacementThreshold))
  ) u_place_horizon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(place_horizon)
  );

  assign place_far       = f2_start_q || !cycle_lt(f2_due_q, place_horizon);
  assign place_o         = f2_valid_q && !flush_i;
  assign place_wheel_o   = place_o && place_far;
  assign place_hold_o    = place_o && !place_far;
  assign place_view_o    = place_o && !f2_start_q;
  assign place_flow_o    = f2_flow_q;
  assign place_channel_o = f2_channel_q;
  assign place_due_o     = f2_due_q;

  // the top bit of the sum is a carry for a rising ramp and a borrow for a falling one
  gap_t f2_ramp;
  logic f2_ramp_limited;

  always_comb begin
    if (!f2_ramp_falling_q) begin
      f2_ramp_limited = f2_ramp_sum_q[GapBits] || f2_ramp_sum_q[GapBits-1:0] > f2_ramp_limit_q;
    end else begin
      f2_ramp_limited = f2_ramp_sum_q[GapBits] || f2_ramp_sum_q[GapBits-1:0] < f2_ramp_limit_q;
    end
    f2_ramp = f2_ramp_limited ? f2_ramp_limit_q : f2_ramp_sum_q[GapBits-1:0];
  end

  // Table writes take the write port when no write-back of another flow needs it. A write to
  // the flow in F2 goes first and drops its write-back, because that cell was formed from the old
  // entry and is stale. A write also waits while an enable is pending, because the enable holds
  // one flow only and forms from the entry it wrote.
  logic f2_write_back;

  assign table_write_go = table_pending_q && table_write_q && !sweep_i && !enable_pending_q &&
      (!f2_valid_q || table_flow_q == f2_flow_q);
  assign f2_write_back = f2_valid_q && !f2_kill_q && !table_write_go;

  always_comb begin
    table_word.setup                = table_setup_q;
    table_word.state.ramp_restart   = 1'b1;
    table_word.state.next_seq       = table_word.setup.initial_seq;
    table_word.state.burst_position = '0;
    table_word.state.ramp_gap       = '0;
    table_word.state.xorshift       = seed_state(table_setup_q.seed);
  end

  always_comb begin
    flow_write_data = f2_flow_word_q;
    flow_write_data.state.ramp_gap = f2_ramp;
    flow_write = 1'b0;
    flow_write_addr = f2_flow_q;
    if (sweep_i) begin
      flow_write      = 1'b1;
      flow_write_addr = sweep_flow_i;
      flow_write_data = '0;
    end else if (table_write_go) begin
      flow_write      = 1'b1;
      flow_write_addr = table_flow_q;
      flow_write_data = table_word;
    end else if (f2_valid_q) begin
      flow_write = !f2_kill_q;
    end
  end

  assign ideal_write              = f2_valid_q;
  assign ideal_write_addr         = f2_flow_q;
  assign ideal_write_data.current = f2_ideal_q;
  // the upper part of I + G was incremented in F1, the gap's add selects it by its carry
  // The low 40 bits add as two halves, the upper half once for each carry of the lower one,
  // because a single carry chain from the F2 registers misses the clock.
  localparam int unsigned SplitBits = GapBits / 2;

  logic [GapBits:0] f2_successor_low;
  logic [SplitBits:0] f2_sum_lower;
  logic [GapBits-SplitBits:0] f2_sum_plain;
  logic [GapBits-SplitBits:0] f2_sum_carry;

  assign f2_sum_lower = {1'b0, f2_ideal_q[SplitBits-1:0]} + {1'b0, f2_gap_q[SplitBits-1:0]};
  assign f2_sum_plain = {1'b0, f2_ideal_q[GapBits-1:SplitBits]} + {1'b0, f2_gap_q[GapBits-1:SplitBits]};
  assign f2_sum_carry = {1'b0, f2_ideal_q[GapBits-1:SplitBits]} + {1'b0, f2_gap_q[GapBits-1:SplitBits]} +
      (GapBits - SplitBits + 1)'(1);
  assign f2_successor_low = {
    f2_sum_lower[SplitBits] ? f2_sum_carry : f2_sum_plain, f2_sum_lower[SplitBits-1:0]
  };
  assign ideal_write_data.successor = {
    f2_successor_low[GapBits] ? f2_ideal_upper_q : f2_ideal_q[IdealBits-1:GapBits],
    f2_successor_low[GapBits-1:0]
  };

  // linked, stale and enable bits, each with its own write enables
  logic drop;
  logic unlink;
  logic table_linked;
  logic table_unreached;
  logic enable_now;

  // a flow the start has not formed yet takes the write from its entry
  assign drop = choose_i && stale_o;
  assign unlink = drop && !enabled_o;
  assign table_linked = linked_q[table_flow_q];
  assign table_unreached = start_busy_o && !(start_read_q && table_flow_q < start_read_flow_q);
  assign enable_now = table_write_go && running_i && table_setup_q.enable && !table_linked &&
      !table_unreached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
      stale_q  <= '0;
      enable_q <= '0;
    end else begin
      if (flush_i) begin
        linked_q <= '0;
        stale_q  <= '0;
      end else begin
        if (table_write_go && table_linked) begin
          stale_q[table_flow_q] <= 1'b1;
        end
        if (drop) begin
          stale_q[choose_flow_i] <= 1'b0;
        end
        if (start_go && f0_enabled) begin
          linked_q[f0_flow] <= 1'b1;
        end
        if (enable_now) begin
          linked_q[table_flow_q] <= 1'b1;
        end
        if (unlink) begin
          linked_q[choose_flow_i] <= 1'b0;
        end
      end
      if (sweep_i) begin
        enable_q[sweep_flow_i] <= 1'b0;
      end else if (table_write_go) begin
        enable_q[table_flow_q] <= table_setup_q.enable;
      end
    end
  end

  // numbers given back at stop
  logic [FLOWS_PER_PORT-1:0] give_back;

  always_comb begin
    give_back = linked_q & ~stale_q;
    if (f1_valid_q) begin
      give_back[f1_flow_q] = 1'b0;
    end
    if (enable_pending_q) begin
      give_back[enable_flow_q] = 1'b0;
    end
    if (f2_write_back) begin
      give_back[f2_flow_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      given_back_q <= '0;
    end else begin
      if (flush_i) begin
        given_back_q <= given_back_q | give_back;
      end else if (f2_valid_q) begin
        given_back_q[f2_flow_q] <= 1'b0;
      end
      if (table_write_go) begin
        given_back_q[table_flow_q] <= 1'b0;
      end
      if (sweep_i) begin
        given_back_q[sweep_flow_i] <= 1'b0;
      end
    end
  end

  // table operation and the enable it may start
  logic table_read_q;
  logic table_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q  <= 1'b0;
      enable_pending_q <= 1'b0;
      table_read_q     <= 1'b0;
      table_done_q     <= 1'b0;
    end else begin
      if (table_i) begin
        table_pending_q <= 1'b1;
      end else if (table_write_go || table_read_go) begin
        table_pending_q <= 1'b0;
      end
      if (enable_now) begin
        enable_pending_q <= 1'b1;
      end else if (enable_go || flush_i) begin
        enable_pending_q <= 1'b0;
      end
      table_read_q <= table_read_go;
      table_done_q <= table_write_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_i) begin
      table_write_q <= table_write_i;
      table_flow_q  <= table_flow_i;
      table_setup_q <= table_setup_i;
    end
    if (enable_now) begin
      enable_flow_q   <= table_flow_q;
      enable_base_q   <= enable_base;
      enable_offset_q <= table_setup_q.offset;
    end
  end

  always_comb begin
    table_data_o = '0;
    table_data_o[0] = flow_read_data.setup.enable;
    table_data_o[3:1] = flow_read_data.setup.channel;
    table_data_o[9:4] = flow_read_data.setup.profile;
    table_data_o[31:16] = flow_read_data.setup.tag;
    table_data_o[WordBits+:SeqBits] = flow_read_data.setup.initial_seq;
    table_data_o[2*WordBits+:18] = flow_read_data.setup.offset;
    table_data_o[3*WordBits+:32] = flow_read_data.setup.seed;
    table_data_o[4*WordBits+:SeqBits] = flow_read_data.state.next_seq - SeqBits'(given_back_q[table_flow_q]);
    table_data_o[5*WordBits] = linked_q[table_flow_q];
    if (!table_read_q) begin
      table_data_o = '0;
    end
  end

  assign table_done_o     = table_read_q || table_done_q;
  assign zero_slip_o      = table_write_go;
  assign zero_slip_flow_o = table_flow_q;

  // a linked flow is never placed again, and the start never meets a commit
  `JTG_ASSERT(NoDoubleLink, start_go && f0_enabled |-> !linked_q[f0_flow])
  `JTG_ASSERT(StartAlone, start_busy_o |-> !choose_i)
  `JTG_ASSERT(ChosenFlowLinked, choose_i |-> linked_q[choose_flow_i])
  `JTG_ASSERT(TableNotBusy, table_i |-> !table_pending_q)
  `JTG_ASSERT(EnableSoon, enable_pending_q && !start_busy_o |-> ##[0:2] !enable_pending_q)
  `JTG_ASSERT(StartReadsAlone, start_read |-> !f0_read)

  // the bit is cleared when a cell is formed or the entry is written, and no commit is made
  // while flushing
  `JTG_ASSERT(NoChoiceInFlush, flush_i |-> !choose_i)
  `JTG_ASSERT(ChosenNotGivenBack, choose_i |-> !given_back_q[choose_flow_i])
  `JTG_ASSERT(NoWriteBackInF1, f1_valid_q && f2_valid_q |-> f1_flow_q != f2_flow_q)
  `JTG_ASSERT(DeltaInRange, f1_valid_q |-> f1_delta <= delta_t'(1 << GapIntBits))

endmodule
