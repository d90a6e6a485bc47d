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
    input  cycle_t                          run_cycle_i,
    input  logic                            running_i,
    input  logic                            flush_i,
    // choice of this cycle
    input  logic                            choose_i,
    input  logic        [     FlowBits-1:0] choose_flow_i,
    input  cycle_t                          choose_due_i,
    input  cell_len_t                       choose_length_i,
    input  cycle_t                          planned_free_i,
    output logic                            stale_o,
    // run start placement of every flow
    input  logic                            start_i,
    output logic                            start_busy_o,
    // active profile of the flow being formed
    output logic                            profile_read_o,
    output logic        [  ProfileBits-1:0] profile_index_o,
    input  profile_t                        profile_i,
    // formed cell, placed in this cycle
    output logic                            place_o,
    output logic                            place_start_o,
    output logic        [     FlowBits-1:0] place_flow_o,
    output channel_t                        place_channel_o,
    output cell_word_t                      place_word_o,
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

  function automatic gap_t ramp_next(gap_t gap, gap_t step, gap_t limit);
    logic [GapBits:0] sum;
    sum = {1'b0, gap} + {step[GapBits-1], step};
    // the top bit of the sum is a carry for a rising ramp and a borrow for a falling one
    if (!step[GapBits-1]) begin
      return (sum[GapBits] || sum[GapBits-1:0] > limit) ? limit : sum[GapBits-1:0];
    end
    return (sum[GapBits] || sum[GapBits-1:0] < limit) ? limit : sum[GapBits-1:0];
  endfunction

  // per-flow bits in flops
  logic [FLOWS_PER_PORT-1:0] linked_q;
  logic [FLOWS_PER_PORT-1:0] stale_q;
  logic [FLOWS_PER_PORT-1:0] given_back_q;
  logic [ProfileBits-1:0] profile_q[FLOWS_PER_PORT];

  assign stale_o = stale_q[choose_flow_i];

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

  // start sequencer
  logic start_busy_q;
  logic [FlowBits-1:0] start_flow_q;

  // table operation state
  logic table_pending_q;
  logic table_write_q;
  logic [FlowBits-1:0] table_flow_q;
  flow_setup_t table_setup_q;
  logic enable_pending_q;
  logic [FlowBits-1:0] enable_flow_q;
  cycle_t enable_cycle_q;
  logic wb_valid_q;
  logic table_write_go;
  logic table_read_go;

  // read port: the choice, then run start, then enabling, then software
  form_mode_e f0_mode;
  logic f0_valid;
  logic [FlowBits-1:0] f0_flow;
  logic start_go;
  logic enable_go;

  always_comb begin
    f0_valid = 1'b0;
    f0_mode = FormNext;
    f0_flow = choose_flow_i;
    start_go = 1'b0;
    enable_go = 1'b0;
    table_read_go = 1'b0;
    if (choose_i) begin
      f0_valid = 1'b1;
      f0_mode  = stale_o ? FormDrop : FormNext;
    end else if (start_busy_q) begin
      f0_valid = 1'b1;
      f0_mode  = FormStart;
      f0_flow  = start_flow_q;
      start_go = 1'b1;
    end else if (enable_pending_q) begin
      f0_valid  = 1'b1;
      f0_mode   = FormEnable;
      f0_flow   = enable_flow_q;
      enable_go = 1'b1;
    end else if (table_pending_q && !table_write_q && !sweep_i) begin
      f0_flow = table_flow_q;
      table_read_go = 1'b1;
    end
  end

  assign flow_read       = f0_valid || table_read_go;
  assign flow_read_addr  = f0_flow;
  assign profile_read_o  = f0_valid;
  assign profile_index_o = profile_q[f0_flow];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_busy_q <= 1'b0;
      start_flow_q <= '0;
    end else if (start_i) begin
      start_busy_q <= 1'b1;
      start_flow_q <= '0;
    end else if (flush_i) begin
      start_busy_q <= 1'b0;
    end else if (start_go) begin
      start_flow_q <= start_flow_q + 1'b1;
      if (start_flow_q == FlowBits'(FLOWS_PER_PORT - 1)) begin
        start_busy_q <= 1'b0;
      end
    end
  end

  assign start_busy_o = start_busy_q;

  // F1: RAM data, forwarded from a write of the read cycle or of this cycle
  logic f1_valid_q;
  form_mode_e f1_mode_q;
  logic [FlowBits-1:0] f1_flow_q;
  cycle_t f1_due_q;
  logic [BeatCountBits-1:0] f1_beats_q;
  cycle_t f1_planned_q;
  cycle_t f1_cycle_q;
  logic f1_kill_q;
  logic flow_collided_q;
  flow_word_t flow_collided_data_q;
  logic ideal_collided_q;
  ideal_word_t ideal_collided_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= f0_valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    f1_mode_q             <= f0_mode;
    f1_flow_q             <= f0_flow;
    f1_due_q              <= choose_due_i;
    f1_beats_q            <= cell_beats(choose_length_i);
    f1_planned_q          <= planned_free_i;
    f1_cycle_q            <= enable_go ? enable_cycle_q : run_cycle_i;
    f1_kill_q             <= 1'b0;
    flow_collided_q       <= flow_write && flow_write_addr == f0_flow;
    flow_collided_data_q  <= flow_write_data;
    ideal_collided_q      <= ideal_write && ideal_write_addr == f0_flow;
    ideal_collided_data_q <= ideal_write_data;
  end

  flow_word_t  f1_flow_word;
  ideal_word_t f1_ideal_word;

  always_comb begin
    if (flow_write && !table_write_go && flow_write_addr == f1_flow_q)
      f1_flow_word = flow_write_data;
    else if (flow_collided_q) f1_flow_word = flow_collided_data_q;
    else f1_flow_word = flow_read_data;
    if (ideal_write && ideal_write_addr == f1_flow_q) f1_ideal_word = ideal_write_data;
    else if (ideal_collided_q) f1_ideal_word = ideal_collided_data_q;
    else f1_ideal_word = ideal_read_data;
  end

  // ideal time and due of the cell formed now
  flow_setup_t f1_setup;
  flow_state_t f1_state;
  logic f1_restart;
  logic f1_ramp_restart;
  ideal_t f1_ideal;
  cycle_t f1_paced_start;
  logic f1_cell;
  logic f1_given_back;
  seq_t f1_seq;
  seq_t f1_next_seq;

  assign f1_setup = f1_flow_word.setup;
  assign f1_state = f1_flow_word.state;
  assign f1_restart = f1_mode_q != FormNext;
  assign f1_ramp_restart = f1_state.ramp_restart || f1_restart;

  // a number given back at the last stop is used again
  assign f1_given_back = given_back_q[f1_flow_q];
  assign f1_seq = f1_given_back ? f1_state.next_seq - 1'b1 : f1_state.next_seq;
  assign f1_next_seq = f1_given_back ? f1_state.next_seq : f1_state.next_seq + 1'b1;

  always_comb begin
    f1_paced_start = f1_due_q;
    if (cycle_lt(f1_paced_start, f1_cycle_q + cycle_t'(PlacementDelay))) begin
      f1_paced_start = f1_cycle_q + cycle_t'(PlacementDelay);
    end
    if (cycle_lt(f1_paced_start, f1_planned_q)) begin
      f1_paced_start = f1_planned_q;
    end
    unique case (f1_mode_q)
      FormNext: begin
        if (f1_ideal_word.paced) begin
          f1_ideal = {f1_paced_start + cycle_t'(f1_beats_q), FracBits'(0)};
        end else begin
          f1_ideal = f1_ideal_word.ideal + IdealBits'(f1_ideal_word.gap);
        end
      end
      FormDrop:  f1_ideal = f1_ideal_word.ideal;
      FormStart: f1_ideal = {cycle_t'(f1_setup.offset), FracBits'(0)};
      default: begin
        f1_ideal = {
          f1_cycle_q + cycle_t'(PlacementDelay) + cycle_t'(f1_setup.offset), FracBits'(0)
        };
      end
    endcase
    f1_cell = (f1_mode_q == FormNext) || f1_setup.enable;
  end

  // gap engine, first stage
  logic [31:0] f1_xorshift;
  logic [31:0] f1_product;
  logic [15:0] f1_burst;
  logic [15:0] f1_position;
  logic [15:0] f1_next_position;
  gap_t f1_gap;
  gap_t f1_ramp;

  always_comb begin
    f1_xorshift = f1_restart ? ((f1_setup.seed == '0) ? 32'd1 : f1_setup.seed) : f1_state.xorshift;
    f1_xorshift = xorshift_step(f1_xorshift);
    f1_product = f1_xorshift[31:16] * profile_i.gap_b[GapBits-1:FracBits];
    f1_burst = (profile_i.burst == '0) ? 16'd1 : profile_i.burst;
    f1_position = f1_restart ? '0 : f1_state.burst_position;
    f1_next_position = (f1_position >= f1_burst - 1'b1) ? '0 : f1_position + 1'b1;
    f1_ramp = f1_ramp_restart ? profile_i.gap_a :
        ramp_next(f1_state.ramp_gap, profile_i.step, profile_i.gap_b);
    unique case (profile_i.kind)
      ProfileOnOff: f1_gap = (f1_position < f1_burst - 1'b1) ? profile_i.gap_a : profile_i.gap_b;
      ProfileRamp: f1_gap = f1_ramp;
      default: f1_gap = profile_i.gap_a;
    endcase
  end

  // F2: placement and the second gap stage
  logic f2_valid_q;
  logic f2_place_q;
  logic f2_start_q;
  logic [FlowBits-1:0] f2_flow_q;
  channel_t f2_channel_q;
  cell_word_t f2_word_q;
  flow_word_t f2_flow_word_q;
  ideal_t f2_ideal_q;
  gap_t f2_gap_q;
  logic f2_random_q;
  logic f2_paced_q;
  logic [31:0] f2_product_q;
  logic f2_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_place_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid_q && f1_cell && !flush_i;
      f2_place_q <= f1_valid_q && f1_cell && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    f2_start_q <= f1_mode_q == FormStart;
    f2_flow_q <= f1_flow_q;
    f2_channel_q <= f1_setup.channel;
    f2_word_q.due <= ideal_ceil(f1_ideal);
    f2_word_q.info.tag <= f1_setup.tag;
    f2_word_q.info.length <= clamp_length(profile_i.length);
    f2_word_q.info.seq <= f1_seq;
    f2_flow_word_q.setup <= f1_setup;
    f2_flow_word_q.state.ramp_restart <= profile_i.kind != ProfileRamp;
    f2_flow_word_q.state.next_seq <= f1_next_seq;
    f2_flow_word_q.state.burst_position <= f1_next_position;
    f2_flow_word_q.state.ramp_gap <= f1_ramp;
    f2_flow_word_q.state.xorshift <= f1_xorshift;
    f2_ideal_q <= f1_ideal;
    f2_gap_q <= f1_gap;
    f2_random_q <= profile_i.kind == ProfileRandom;
    f2_paced_q <= profile_i.kind == ProfilePaced;
    f2_product_q <= f1_product;
    f2_kill_q <= f1_kill_q || (table_write_go && table_flow_q == f1_flow_q);
  end

  assign place_o         = f2_place_q;
  assign place_start_o   = f2_start_q;
  assign place_flow_o    = f2_flow_q;
  assign place_channel_o = f2_channel_q;
  assign place_word_o    = f2_word_q;

  logic [GapBits:0] f2_random_sum;
  gap_t f2_gap;

  assign f2_random_sum = {1'b0, f2_gap_q} + {1'b0, f2_product_q, 8'b0};
  assign f2_gap = !f2_random_q ? f2_gap_q : (f2_random_sum[GapBits] ? '1 : f2_random_sum[GapBits-1:0]);

  // F3: write back, the state only when no table write came in between
  logic [FlowBits-1:0] wb_flow_q;
  flow_word_t wb_flow_word_q;
  ideal_word_t wb_ideal_word_q;
  logic wb_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= f2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_flow_q       <= f2_flow_q;
    wb_flow_word_q  <= f2_flow_word_q;
    wb_ideal_word_q <= '{ideal: f2_ideal_q, gap: f2_gap, paced: f2_paced_q};
    wb_kill_q       <= f2_kill_q || (table_write_go && table_flow_q == f2_flow_q);
  end

  // table writes take the write port when no write-back needs it
  assign table_write_go = table_pending_q && table_write_q && !wb_valid_q && !sweep_i;

  flow_word_t table_word;

  always_comb begin
    table_word.setup                = table_setup_q;
    table_word.state.ramp_restart          = 1'b1;
    table_word.state.next_seq       = table_word.setup.initial_seq;
    table_word.state.burst_position = '0;
    table_word.state.ramp_gap       = '0;
    table_word.state.xorshift       = (table_setup_q.seed == '0) ? 32'd1 : table_setup_q.seed;
  end

  always_comb begin
    flow_write      = 1'b0;
    flow_write_addr = wb_flow_q;
    flow_write_data = wb_flow_word_q;
    if (sweep_i) begin
      flow_write      = 1'b1;
      flow_write_addr = sweep_flow_i;
      flow_write_data = '0;
    end else if (wb_valid_q) begin
      flow_write = !(wb_kill_q || (table_write_go && table_flow_q == wb_flow_q));
    end else if (table_write_go) begin
      flow_write      = 1'b1;
      flow_write_addr = table_flow_q;
      flow_write_data = table_word;
    end
  end

  assign ideal_write      = wb_valid_q;
  assign ideal_write_addr = wb_flow_q;
  assign ideal_write_data = wb_ideal_word_q;

  // linked and stale bits, a flow unlinked by a drop in this cycle counts as unlinked
  logic unlinking;
  logic table_linked;
  logic enable_now;

  assign unlinking = f1_valid_q && f1_mode_q == FormDrop && !f1_setup.enable;
  assign table_linked = linked_q[table_flow_q] && !(unlinking && f1_flow_q == table_flow_q);
  assign enable_now = table_write_go && running_i && table_word.setup.enable && !table_linked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
      stale_q  <= '0;
    end else if (flush_i) begin
      linked_q <= '0;
      stale_q  <= '0;
    end else begin
      if (table_write_go && table_linked) begin
        stale_q[table_flow_q] <= 1'b1;
      end
      if (choose_i && stale_o) begin
        stale_q[choose_flow_i] <= 1'b0;
      end
      if (unlinking) begin
        linked_q[f1_flow_q] <= 1'b0;
      end
      if (f2_place_q) begin
        linked_q[f2_flow_q] <= 1'b1;
      end
      if (enable_now) begin
        linked_q[table_flow_q] <= 1'b1;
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
    if (f2_valid_q && !f2_kill_q) begin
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

  always_ff @(posedge clk_i) begin
    if (table_write_go) begin
      profile_q[table_flow_q] <= table_word.setup.profile;
    end else if (sweep_i) begin
      profile_q[sweep_flow_i] <= '0;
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
      enable_flow_q  <= table_flow_q;
      enable_cycle_q <= run_cycle_i;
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

  // a linked flow is never placed again, and the start never meets a choice
  `JTG_ASSERT(NoDoubleLink, f2_place_q && f2_start_q |-> !linked_q[f2_flow_q])
  `JTG_ASSERT(StartAlone, start_busy_q |-> !choose_i)
  `JTG_ASSERT(ChosenFlowLinked, choose_i |-> linked_q[choose_flow_i])
  `JTG_ASSERT(TableNotBusy, table_i |-> !table_pending_q)
  `JTG_ASSERT(EnableSoon, enable_pending_q |-> ##[0:2] !enable_pending_q)

  // the bit is cleared when a cell is formed or the entry is written, and no choice is made
  // while flushing
  `JTG_ASSERT(NoChoiceInFlush, flush_i |-> !choose_i)
  `JTG_ASSERT(ChosenNotGivenBack, choose_i |-> !given_back_q[choose_flow_i])

endmodule
