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
    input  logic                            view_flush_i,
    // commit of this cycle
    input  logic                            choose_i,
    input  logic        [     FlowBits-1:0] choose_flow_i,
    input  logic        [   FieldReads-1:0][FlowBits-1:0] choose_read_flow_i,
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
    output logic        [  NumChannels-1:0] forming_channel_hot_o,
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
    output logic        [  NumChannels-1:0] place_channel_hot_o,
    output cycle_t                          place_due_o,
    output cycle_t                          place_wheel_due_o,
    // transmit flow table
    input  logic                            table_i,
    input  logic                            table_write_i,
    input  logic        [     FlowBits-1:0] table_flow_i,
    input  flow_setup_t                     table_setup_i,
    output logic                            table_done_o,
    output logic        [TableDataBits-1:0] table_data_o,
    output logic                            zero_slip_o,
    output logic        [     FlowBits-1:0] zero_slip_flow_o,
    // stale bits of the flows at the heads and entries
    input  logic        [   StaleReads-1:0][FlowBits-1:0] stale_read_flow_i,
    output logic        [   StaleReads-1:0]               stale_read_o
);

  // flow and ideal RAMs
  logic flow_read;
  logic [FlowBits-1:0] flow_read_addr;
  flow_word_t flow_read_data;
  logic flow_write;
  logic [FlowBits-1:0] flow_write_addr;
  flow_word_t flow_write_data;
  flow_word_t table_read_word;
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

  // run cycle at the placement delay, taken by an enable as its first due's base
  cycle_t enable_base;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(PlacementDelay))
  ) u_enable_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(enable_base)
  );

  // table operation, per-flow bits, start sequencer and the pending enable
  logic table_write_go;
  logic table_read_go;
  logic [FlowBits-1:0] table_flow;
  half_t table_half;
  flow_word_t table_word;
  logic start_read;
  logic [FlowBits-1:0] start_read_flow;
  logic start_slot;
  logic [FlowBits-1:0] start_slot_flow;
  logic start_enabled;
  logic f0_read;
  logic f1_valid_q;
  logic [FlowBits-1:0] f1_flow_q;
  logic f1_given_back;
  logic f2_valid_q;
  logic [FlowBits-1:0] f2_flow_q;
  logic f2_write_back;
  logic f2_fields_write;
  logic enable_go;
  logic enable_pending;
  logic [FlowBits-1:0] enable_flow;
  half_t enable_half;
  channel_t enable_channel;
  logic [ProfileBits-1:0] enable_profile;

  jtg_sched_table #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sweep_i          (sweep_i),
      .sweep_flow_i     (sweep_flow_i),
      .running_i        (running_i),
      .flush_i          (flush_i),
      .table_i          (table_i),
      .table_write_i    (table_write_i),
      .table_flow_i     (table_flow_i),
      .table_setup_i    (table_setup_i),
      .table_done_o     (table_done_o),
      .table_data_o     (table_data_o),
      .zero_slip_o      (zero_slip_o),
      .zero_slip_flow_o (zero_slip_flow_o),
      .write_go_o       (table_write_go),
      .read_go_o        (table_read_go),
      .flow_o           (table_flow),
      .half_o           (table_half),
      .word_o           (table_word),
      .choose_i         (choose_i),
      .choose_flow_i    (choose_flow_i),
      .stale_o          (stale_o),
      .enabled_o        (enabled_o),
      .start_i          (start_i),
      .start_busy_o     (start_busy_o),
      .start_read_o     (start_read),
      .start_read_flow_o(start_read_flow),
      .start_slot_o     (start_slot),
      .start_slot_flow_o(start_slot_flow),
      .start_enabled_o  (start_enabled),
      .read_taken_i     (f0_read || start_read),
      .read_data_i      (table_read_word),
      .f1_valid_i       (f1_valid_q),
      .f1_flow_i        (f1_flow_q),
      .f2_valid_i       (f2_valid_q),
      .f2_flow_i        (f2_flow_q),
      .f2_write_back_i  (f2_write_back),
      .f1_given_back_o  (f1_given_back),
      .enable_base_i    (enable_base),
      .enable_go_i      (enable_go),
      .enable_pending_o (enable_pending),
      .enable_flow_o    (enable_flow),
      .enable_base_o    (enable_base_o),
      .enable_offset_o  (enable_offset_o),
      .enable_half_o    (enable_half),
      .enable_channel_o (enable_channel),
      .enable_profile_o (enable_profile),
      .stale_read_flow_i(stale_read_flow_i),
      .stale_read_o     (stale_read_o)
  );

  // Formation slot: the commit, then the run start, then the enable. Only the RAM addresses
  // follow the late commit, every flop array read is addressed from registers.
  logic enable_slot;
  logic f0_valid;

  assign enable_slot = enable_pending && !start_busy_o;
  assign enable_go   = enable_slot && !choose_i;
  assign f0_valid    = choose_i || start_slot || enable_slot;
  assign f0_read     = choose_i || enable_go;
  assign flow_read   = f0_read || start_read || table_read_go;

  // RAM data of the cycle after a read, forwarded from a write in the read cycle or in this one.
  // Each read address is compared with the write address on its own and the late commit picks
  // among the results, so the RAM address net is no register's input.
  logic flow_collided_q;
  flow_word_t flow_collided_data_q;
  logic ideal_collided_q;
  ideal_word_t ideal_collided_data_q;
  ideal_t f2_collided_successor;
  flow_word_t start_word;
  logic [FlowBits-1:0] read_flow;
  logic flow_collided;
  logic ideal_collided;

  always_comb begin
    read_flow      = enable_flow;
    flow_collided  = flow_write_addr == enable_flow;
    ideal_collided = ideal_write_addr == enable_flow;
    if (start_read) begin
      read_flow      = start_read_flow;
      flow_collided  = flow_write_addr == start_read_flow;
      ideal_collided = ideal_write_addr == start_read_flow;
    end else if (table_read_go) begin
      read_flow      = table_flow;
      flow_collided  = flow_write_addr == table_flow;
      ideal_collided = ideal_write_addr == table_flow;
    end else if (choose_i) begin
      read_flow      = choose_flow_i;
      flow_collided  = flow_write_addr == choose_flow_i;
      ideal_collided = ideal_write_addr == choose_flow_i;
    end
  end

  assign flow_read_addr = read_flow;

  // A table read can meet only the write-back of F2. Its collision flag is kept apart from the
  // formation's, so the table data select adds no load to that forward.
  logic table_collided_q;

  always_ff @(posedge clk_i) begin
    flow_collided_q       <= flow_write && flow_collided;
    flow_collided_data_q  <= flow_write_data;
    ideal_collided_q      <= ideal_write && ideal_collided;
    ideal_collided_data_q <= '{current: ideal_write_data.current, successor: f2_collided_successor};
    table_collided_q      <= flow_write && flow_write_addr == table_flow;
  end

  assign table_read_word = table_collided_q ? flow_collided_data_q : flow_read_data;

  always_comb begin
    if (table_write_go && table_flow == start_slot_flow) start_word = table_word;
    else if (flow_collided_q) start_word = flow_collided_data_q;
    else start_word = flow_read_data;
  end

  // fields of the selection's flow and the profile number of the slot
  delta_t f0_delta;
  half_t f0_half;
  logic f0_paced;
  cycle_t f0_next_due;
  channel_t f0_channel;
  logic [ProfileBits-1:0] f0_profile;
  logic [FlowBits-1:0] f0_profile_flow;
  form_fields_t f2_fields_q;
  logic [FlowBits-1:0] f2_forward_flow_q;

  assign f0_profile_flow = start_slot ? start_slot_flow : choose_flow_i;

  jtg_sched_fields #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_fields (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_i        (sweep_i),
      .sweep_flow_i   (sweep_flow_i),
      .start_i        (start_i),
      .free_beats_i   (free_beats_i),
      .flow_i         (choose_flow_i),
      .read_flow_i    (choose_read_flow_i),
      .commit_due_i   (choose_due_i),
      .profile_flow_i (f0_profile_flow),
      .table_write_i  (table_write_go),
      .table_flow_i   (table_flow),
      .table_half_i   (table_half),
      .table_channel_i(table_word.setup.channel),
      .table_profile_i(table_word.setup.profile),
      .write_i        (f2_fields_write),
      .write_flow_i   (f2_flow_q),
      .forward_flow_i (f2_forward_flow_q),
      .write_fields_i (f2_fields_q),
      .delta_o        (f0_delta),
      .half_o         (f0_half),
      .paced_o        (f0_paced),
      .paced_due_o    (paced_due_o),
      .due_o          (f0_next_due),
      .channel_o      (f0_channel),
      .profile_o      (f0_profile)
  );

  assign successor_delta_o = f0_delta;
  assign successor_paced_o = f0_paced;

  // the profile number is picked before the spread read and the profile RAM row
  assign profile_read_o = f0_valid;
  assign profile_index_o = (choose_i || start_slot) ? f0_profile : enable_profile;

  // slot operands, each read in parallel and picked by the late commit
  half_t f0_start_half;
  half_t f0_half_picked;
  channel_t f0_channel_picked;

  assign f0_start_half = next_half(seed_state(start_word.setup.seed));

  always_comb begin
    if (start_slot) begin
      f0_half_picked    = f0_start_half;
      f0_channel_picked = start_word.setup.channel;
    end else if (choose_i) begin
      f0_half_picked    = f0_half;
      f0_channel_picked = f0_channel;
    end else begin
      f0_half_picked    = enable_half;
      f0_channel_picked = enable_channel;
    end
  end

  // F1 registers. The mode is kept as one flag for each group of users to bound its fanout.
  logic f0_next;
  logic f0_enabled;
  logic f1_drop_q;
  logic f1_start_q;
  logic f1_next_ideal_q;
  logic f1_drop_ideal_q;
  logic f1_start_ideal_q;
  logic f1_restart_q;
  logic f1_start_state_q;
  logic f1_start_due_q;
  logic f1_enable_due_sel_q;
  logic f1_start_channel_q;
  cycle_t f1_due_q;
  logic f1_paced_q;
  cycle_t f1_enable_due_q;
  channel_t f1_channel_q;
  logic [NumChannels-1:0] f1_channel_hot_q;
  half_t f1_half_q;
  logic [GapIntBits-1:0] f1_spread_q;
  flow_word_t f1_start_word_q;

  assign f0_next = choose_i && !stale_o;

  // first due of the pending enable
  cycle_t f0_enable_due;
  logic unused_enable_carry;

  jtg_prefix_adder #(
      .WIDTH(CycleBits)
  ) u_enable_due (
      .a_i    (enable_base_o),
      .b_i    (cycle_t'(enable_offset_o)),
      .carry_i(1'b0),
      .sum_o  (f0_enable_due),
      .carry_o(unused_enable_carry)
  );

  always_comb begin
    f0_enabled = 1'b1;
    if (choose_i) begin
      f0_enabled = !stale_o || enabled_o;
    end else if (start_slot) begin
      f0_enabled = start_enabled;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f0_valid && f0_enabled && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    f1_drop_q <= choose_i && stale_o;
    f1_start_q <= start_slot;
    f1_next_ideal_q <= f0_next;
    f1_drop_ideal_q <= choose_i && stale_o;
    f1_start_ideal_q <= start_slot;
    f1_restart_q <= !f0_next;
    f1_start_state_q <= start_slot;
    f1_start_due_q <= start_slot;
    f1_enable_due_sel_q <= !choose_i && !start_slot;
    f1_start_channel_q <= start_slot;
    f1_flow_q <= choose_i ? choose_flow_i : start_slot ? start_slot_flow : enable_flow;
    f1_due_q <= stale_o ? choose_due_i : f0_next_due;
    f1_paced_q <= f0_paced && f0_next;
    f1_enable_due_q <= f0_enable_due;
    f1_channel_q <= f0_channel_picked;
    f1_channel_hot_q <= NumChannels'(1) << f0_channel_picked;
    f1_half_q <= f0_half_picked;
    f1_spread_q <= profile_spread_i;
    f1_start_word_q <= start_word;
  end

  flow_word_t  f1_flow_word;
  ideal_word_t f1_ideal_word;

  // Only a write of the read cycle is forwarded. The write-back of F2 is never to the flow in
  // F1, and a table write in F1 kills the formation instead.
  always_comb begin
    if (f1_start_state_q) f1_flow_word = f1_start_word_q;
    else if (flow_collided_q) f1_flow_word = flow_collided_data_q;
    else f1_flow_word = flow_read_data;
    f1_ideal_word = ideal_collided_q ? ideal_collided_data_q : ideal_read_data;
  end

  // ideal time and due of the cell formed now
  flow_setup_t f1_setup;
  flow_state_t f1_state;
  ideal_t f1_ideal;
  cycle_t f1_due;
  seq_t f1_seq;
  seq_t f1_next_seq;

  assign f1_setup = f1_flow_word.setup;
  assign f1_state = f1_flow_word.state;

  // a number given back at the last stop is used again
  assign f1_seq = f1_given_back ? f1_state.next_seq - 1'b1 : f1_state.next_seq;
  assign f1_next_seq = f1_given_back ? f1_state.next_seq : f1_state.next_seq + 1'b1;

  always_comb begin
    if (f1_next_ideal_q) begin
      f1_ideal = f1_paced_q ? {f1_due_q, FracBits'(0)} : f1_ideal_word.successor;
    end else if (f1_drop_ideal_q) begin
      f1_ideal = f1_ideal_word.current;
    end else if (f1_start_ideal_q) begin
      f1_ideal = {cycle_t'(f1_setup.offset), FracBits'(0)};
    end else begin
      f1_ideal = {f1_enable_due_q, FracBits'(0)};
    end
    if (f1_start_due_q) begin
      f1_due = cycle_t'(f1_setup.offset);
    end else if (f1_enable_due_sel_q) begin
      f1_due = f1_enable_due_q;
    end else begin
      f1_due = f1_due_q;
    end
  end

  // gap, delta and profile state of the cell formed now
  logic [31:0] f1_xorshift;
  logic [15:0] f1_next_position;
  gap_t f1_ramp;
  gap_t f1_gap;
  delta_t f1_delta;

  jtg_sched_gap u_gap (
      .profile_i (profile_i),
      .restart_i (f1_restart_q),
      .state_i   (f1_state),
      .seed_i    (f1_setup.seed),
      .fraction_i(f1_ideal[FracBits-1:0]),
      .half_i    (f1_half_q),
      .spread_i  (f1_spread_q),
      .gap_o     (f1_gap),
      .delta_o   (f1_delta),
      .ramp_o    (f1_ramp),
      .xorshift_o(f1_xorshift),
      .position_o(f1_next_position)
  );

  // successor fields to the cell store
  cell_info_t f1_info;

  always_comb begin
    f1_info.tag    = f1_setup.tag;
    f1_info.length = clamp_length(profile_i.length);
    f1_info.seq    = f1_seq;
  end

  assign forming_o             = f1_valid_q && !f1_start_q;
  assign forming_drop_o        = f1_drop_q;
  assign forming_flow_o        = f1_flow_q;
  assign forming_channel_o     = f1_channel_q;
  assign forming_channel_hot_o = f1_channel_hot_q;
  assign forming_due_o         = f1_due;

  assign store_write_o         = f1_valid_q && !flush_i;
  assign store_flow_o          = f1_flow_q;
  assign store_info_o          = f1_info;

  // formation fields of the new cell, written from F2, and its channel one-hot for the select stage
  form_fields_t f1_fields;
  logic [NumChannels-1:0] f1_channel_hot;

  always_comb begin
    f1_fields.delta   = f1_delta;
    f1_fields.half    = next_half(f1_xorshift);
    f1_fields.beats   = cell_beats(f1_info.length);
    f1_fields.paced   = profile_i.kind == ProfilePaced;
    f1_fields.channel = f1_start_channel_q ? f1_setup.channel : f1_channel_q;
    f1_channel_hot    = f1_start_channel_q ? NumChannels'(1) << f1_setup.channel : f1_channel_hot_q;
  end

  // The low 40 bits of I + G leave F1 as bit and group propagates and generates, so F2 only
  // resolves carries. The group terms have a register copy for each quarter of the upper bits
  // of the RAM's write data and another set for the collision register, to keep each carry's
  // load small.
  localparam int unsigned SuccessorCopies = 4;
  localparam int unsigned UpperBits = IdealBits - GapBits;
  localparam int unsigned UpperPart = UpperBits / SuccessorCopies;
  localparam int unsigned GroupBits = 8;
  localparam int unsigned Groups = GapBits / GroupBits;

  gap_t f1_successor_propagate;
  gap_t f1_successor_generate;
  logic [Groups-1:0] f1_group_propagate;
  logic [Groups-1:0] f1_group_generate;

  assign f1_successor_propagate = f1_ideal[GapBits-1:0] ^ f1_gap;
  assign f1_successor_generate  = f1_ideal[GapBits-1:0] & f1_gap;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    logic [GroupBits-1:0] unused_sum;

    assign f1_group_propagate[group] = &f1_successor_propagate[group*GroupBits+:GroupBits];

    jtg_prefix_adder #(
        .WIDTH(GroupBits)
    ) u_group (
        .a_i    (f1_ideal[group*GroupBits+:GroupBits]),
        .b_i    (f1_gap[group*GroupBits+:GroupBits]),
        .carry_i(1'b0),
        .sum_o  (unused_sum),
        .carry_o(f1_group_generate[group])
    );
  end

  // F2: placement, ideal times and the write-back
  logic f2_start_q;
  channel_t f2_channel_q;
  logic [NumChannels-1:0] f2_channel_hot_q;
  cycle_t f2_due_q;
  cycle_t f2_wheel_due_q;
  cycle_t f2_horizon_due_q;
  flow_word_t f2_flow_word_q;
  ideal_t f2_ideal_q;
  logic [IdealBits-GapBits-1:0] f2_ideal_upper_q;
  gap_t f2_successor_propagate_q;
  gap_t f2_successor_generate_q;
  logic [SuccessorCopies-1:0][Groups-1:0] f2_group_propagate_q;
  logic [SuccessorCopies-1:0][Groups-1:0] f2_group_generate_q;
  logic [SuccessorCopies-1:0][Groups-1:0] f2_collided_group_propagate_q;
  logic [SuccessorCopies-1:0][Groups-1:0] f2_collided_group_generate_q;
  logic f2_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    f2_start_q                          <= f1_start_q;
    f2_flow_q                           <= f1_flow_q;
    f2_forward_flow_q                   <= f1_flow_q;
    f2_channel_q                        <= f1_fields.channel;
    f2_channel_hot_q                    <= f1_channel_hot;
    f2_due_q                            <= f1_due;
    f2_wheel_due_q                      <= f1_due;
    f2_horizon_due_q                    <= f1_due;
    f2_flow_word_q.setup                <= f1_setup;
    f2_flow_word_q.state.ramp_restart   <= profile_i.kind != ProfileRamp;
    f2_flow_word_q.state.next_seq       <= f1_next_seq;
    f2_flow_word_q.state.burst_position <= f1_next_position;
    f2_flow_word_q.state.ramp_gap       <= f1_ramp;
    f2_flow_word_q.state.xorshift       <= f1_xorshift;
    f2_ideal_q                          <= f1_ideal;
    f2_ideal_upper_q                    <= f1_ideal[IdealBits-1:GapBits] + 1'b1;
    f2_successor_propagate_q            <= f1_successor_propagate;
    f2_successor_generate_q             <= f1_successor_generate;
    f2_kill_q                           <= table_write_go && table_flow == f1_flow_q;
    f2_fields_q                         <= f1_fields;
    for (int copy = 0; copy < SuccessorCopies; copy++) begin
      f2_group_propagate_q[copy]          <= f1_group_propagate;
      f2_group_generate_q[copy]           <= f1_group_generate;
      f2_collided_group_propagate_q[copy] <= f1_group_propagate;
      f2_collided_group_generate_q[copy]  <= f1_group_generate;
    end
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

  // The select stage's placed flag takes a copy of the clear of its own, away from the fanout
  // of flush_i, because the mover search waits for it.
  assign place_far           = f2_start_q || !cycle_lt(f2_horizon_due_q, place_horizon);
  assign place_o             = f2_valid_q && !flush_i;
  assign place_wheel_o       = place_o && place_far;
  assign place_hold_o        = place_o && !place_far;
  assign place_view_o        = f2_valid_q && !view_flush_i && !f2_start_q;
  assign place_flow_o        = f2_flow_q;
  assign place_channel_o     = f2_channel_q;
  assign place_channel_hot_o = f2_channel_hot_q;
  assign place_due_o         = f2_due_q;
  assign place_wheel_due_o   = f2_wheel_due_q;

  // A flow write to the flow in F2 goes first and drops its write-back, because that cell was
  // formed from the old entry and is stale. The fields array still takes its delta, beats and
  // paced bit, and the write's half and channel.
  assign f2_write_back   = f2_valid_q && !f2_kill_q && !table_write_go;
  assign f2_fields_write = f2_valid_q && !f2_kill_q;

  always_comb begin
    flow_write_data = f2_flow_word_q;
    flow_write = 1'b0;
    flow_write_addr = f2_flow_q;
    if (sweep_i) begin
      flow_write      = 1'b1;
      flow_write_addr = sweep_flow_i;
      flow_write_data = '0;
    end else if (table_write_go) begin
      flow_write      = 1'b1;
      flow_write_addr = table_flow;
      flow_write_data = table_word;
    end else if (f2_valid_q) begin
      flow_write = !f2_kill_q;
    end
  end

  assign ideal_write              = f2_valid_q;
  assign ideal_write_addr         = f2_flow_q;
  assign ideal_write_data.current = f2_ideal_q;

  // I + G from the F1 terms: the low bits and a carry out for each quarter of the upper bits,
  // whose increment was formed in F1
  function automatic gap_t successor_low(gap_t propagate, gap_t generate_bits,
                                         logic [Groups-1:0] group_propagate,
                                         logic [Groups-1:0] group_generate);
    logic group_carry;
    logic carry;
    group_carry = 1'b0;
    for (int group = 0; group < Groups; group++) begin
      carry = group_carry;
      for (int bit_index = group * GroupBits; bit_index < (group + 1) * GroupBits; bit_index++) begin
        successor_low[bit_index] = propagate[bit_index] ^ carry;
        carry = generate_bits[bit_index] | (propagate[bit_index] & carry);
      end
      group_carry = group_generate[group] | (group_propagate[group] & group_carry);
    end
  endfunction

  function automatic logic successor_carry(logic [Groups-1:0] group_propagate,
                                           logic [Groups-1:0] group_generate);
    successor_carry = 1'b0;
    for (int group = 0; group < Groups; group++) begin
      successor_carry = group_generate[group] | (group_propagate[group] & successor_carry);
    end
  endfunction

  gap_t f2_successor_low;
  gap_t f2_collided_low;
  logic [SuccessorCopies-1:0] f2_successor_carry;
  logic [SuccessorCopies-1:0] f2_collided_carry;
  logic [UpperBits-1:0] f2_successor_upper;
  logic [UpperBits-1:0] f2_collided_upper;

  always_comb begin
    f2_successor_low = successor_low(f2_successor_propagate_q, f2_successor_generate_q,
                                     f2_group_propagate_q[0], f2_group_generate_q[0]);
    f2_collided_low = successor_low(f2_successor_propagate_q, f2_successor_generate_q,
                                    f2_collided_group_propagate_q[0],
                                    f2_collided_group_generate_q[0]);
    for (int copy = 0; copy < SuccessorCopies; copy++) begin
      f2_successor_carry[copy] = successor_carry(f2_group_propagate_q[copy],
                                                 f2_group_generate_q[copy]);
      f2_collided_carry[copy] = successor_carry(f2_collided_group_propagate_q[copy],
                                                f2_collided_group_generate_q[copy]);
    end
    for (int bit_index = 0; bit_index < UpperBits; bit_index++) begin
      f2_successor_upper[bit_index] = f2_successor_carry[bit_index/UpperPart] ?
          f2_ideal_upper_q[bit_index] : f2_ideal_q[GapBits+bit_index];
      f2_collided_upper[bit_index] = f2_collided_carry[bit_index/UpperPart] ?
          f2_ideal_upper_q[bit_index] : f2_ideal_q[GapBits+bit_index];
    end
  end

  assign f2_collided_successor = {f2_collided_upper, f2_collided_low};
  assign ideal_write_data.successor = {f2_successor_upper, f2_successor_low};

  `JTG_ASSERT(StartReadsAlone, start_read |-> !f0_read)
  `JTG_ASSERT(TableReadMeetsWriteBack,
              table_read_go && flow_write && flow_write_addr == table_flow |-> f2_write_back)
  `JTG_ASSERT(NoWriteBackInF1, f1_valid_q && f2_valid_q |-> f1_flow_q != f2_flow_q)
  `JTG_ASSERT(CommitNotInF1, choose_i && f1_valid_q |-> f1_flow_q != choose_flow_i)
  `JTG_ASSERT(FormingChannelHot, f1_valid_q |-> f1_channel_hot_q == NumChannels'(1) << f1_channel_q)
  `JTG_ASSERT(PlaceChannelHot, f2_valid_q |-> f2_channel_hot_q == NumChannels'(1) << f2_channel_q)
  `JTG_ASSERT(SuccessorGroupCopies,
              f2_group_propagate_q == {SuccessorCopies{f2_group_propagate_q[0]}} &&
              f2_group_generate_q == {SuccessorCopies{f2_group_generate_q[0]}})
  `JTG_ASSERT(CollidedGroupCopies,
              f2_collided_group_propagate_q == f2_group_propagate_q &&
              f2_collided_group_generate_q == f2_group_generate_q)
  `JTG_ASSERT(CollidedSuccessor, f2_collided_successor == ideal_write_data.successor)
  `JTG_ASSERT(WheelDueCopy, f2_wheel_due_q == f2_due_q)
  `JTG_ASSERT(ViewFlushCopy, view_flush_i == flush_i)
  `JTG_ASSERT(HorizonDueCopy, f2_horizon_due_q == f2_due_q)
  `JTG_ASSERT(DeltaInRange, f1_valid_q |-> f1_delta <= delta_t'(1 << GapIntBits))

endmodule
