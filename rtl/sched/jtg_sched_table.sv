`include "jtg_assert.svh"

module jtg_sched_table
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
    // transmit flow table requests
    input  logic                            table_i,
    input  logic                            table_write_i,
    input  logic        [     FlowBits-1:0] table_flow_i,
    input  flow_setup_t                     table_setup_i,
    output logic                            table_done_o,
    output logic        [TableDataBits-1:0] table_data_o,
    output logic                            zero_slip_o,
    output logic        [     FlowBits-1:0] zero_slip_flow_o,
    // write and read performed in this cycle
    output logic                            write_go_o,
    output logic                            read_go_o,
    output logic        [     FlowBits-1:0] flow_o,
    output half_t                           half_o,
    output flow_word_t                      word_o,
    // commit of this cycle
    input  logic                            choose_i,
    input  logic        [     FlowBits-1:0] choose_flow_i,
    output logic                            stale_o,
    output logic                            enabled_o,
    // run start sequencer, one read ahead of its formation slot
    input  logic                            start_i,
    output logic                            start_busy_o,
    output logic                            start_read_o,
    output logic        [     FlowBits-1:0] start_read_flow_o,
    output logic                            start_slot_o,
    output logic        [     FlowBits-1:0] start_slot_flow_o,
    output logic                            start_enabled_o,
    // flow RAM read port and the formation stages
    input  logic                            read_taken_i,
    input  flow_word_t                      read_data_i,
    input  logic                            f1_valid_i,
    input  logic        [     FlowBits-1:0] f1_flow_i,
    input  logic                            f2_valid_i,
    input  logic        [     FlowBits-1:0] f2_flow_i,
    input  logic                            f2_write_back_i,
    output logic                            f1_given_back_o,
    // enable waiting for its formation slot
    input  cycle_t                          enable_base_i,
    input  logic                            enable_go_i,
    output logic                            enable_pending_o,
    output logic        [     FlowBits-1:0] enable_flow_o,
    output cycle_t                          enable_base_o,
    output logic        [             17:0] enable_offset_o,
    output half_t                           enable_half_o,
    output channel_t                        enable_channel_o,
    output logic        [  ProfileBits-1:0] enable_profile_o,
    // stale bits of the flows at the heads and entries, for their flags in the next cycle
    input  logic        [   StaleReads-1:0][FlowBits-1:0] stale_read_flow_i,
    output logic        [   StaleReads-1:0]               stale_read_o
);

  localparam int unsigned WordBits = AxilDataBits;

  // per-flow bits
  logic [FLOWS_PER_PORT-1:0] enable_q;
  logic [FLOWS_PER_PORT-1:0] linked_q;
  logic [FLOWS_PER_PORT-1:0] stale_q;
  logic [FLOWS_PER_PORT-1:0] given_back_q;

  // pending operation
  logic table_pending_q;
  logic table_write_q;
  logic [FlowBits-1:0] table_flow_q;
  flow_setup_t table_setup_q;
  logic enable_pending_q;
  logic [FlowBits-1:0] enable_flow_q;
  cycle_t enable_base_q;
  logic [17:0] enable_offset_q;
  half_t enable_half_q;
  channel_t enable_channel_q;
  logic [ProfileBits-1:0] enable_profile_q;

  // start sequencer
  logic start_busy_q;
  logic [FlowBits-1:0] start_flow_q;
  logic start_slot_q;
  logic [FlowBits-1:0] start_slot_flow_q;
  logic start_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_busy_q <= 1'b0;
      start_flow_q <= '0;
      start_slot_q <= 1'b0;
    end else if (start_i) begin
      start_busy_q <= 1'b1;
      start_flow_q <= '0;
      start_slot_q <= 1'b0;
    end else if (flush_i) begin
      start_busy_q <= 1'b0;
      start_slot_q <= 1'b0;
    end else begin
      start_slot_q <= start_busy_q;
      if (start_busy_q) begin
        start_flow_q <= start_flow_q + 1'b1;
        if (start_flow_q == FlowBits'(FLOWS_PER_PORT - 1)) begin
          start_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    start_slot_flow_q <= start_flow_q;
  end

  assign start_busy = start_busy_q || start_slot_q;
  assign start_busy_o = start_busy;
  assign start_read_o = start_busy_q;
  assign start_read_flow_o = start_flow_q;
  assign start_slot_o = start_slot_q;
  assign start_slot_flow_o = start_slot_flow_q;

  // The flow of a pending write is compared with the flow entering F2 one cycle ahead, so the
  // go condition is formed from registers.
  logic [FlowBits-1:0] table_flow_next;
  logic f2_match_q;

  assign table_flow_next = table_i ? table_flow_i : table_flow_q;

  always_ff @(posedge clk_i) begin
    f2_match_q <= table_flow_next == f1_flow_i;
  end

  // Writes take the write port when no write-back of another flow needs it, and wait while an
  // enable is pending, because the enable holds one flow only and forms from the entry it wrote.
  logic write_go;
  logic read_go;

  assign write_go = table_pending_q && table_write_q && !sweep_i && !enable_pending_q &&
      (!f2_valid_i || f2_match_q);
  assign read_go = table_pending_q && !table_write_q && !sweep_i && !read_taken_i;

  assign write_go_o = write_go;
  assign read_go_o = read_go;
  assign flow_o = table_flow_q;
  assign half_o = next_half(seed_state(table_setup_q.seed));

  // a written entry restarts its state
  always_comb begin
    word_o.setup                = table_setup_q;
    word_o.state.ramp_restart   = 1'b1;
    word_o.state.next_seq       = table_setup_q.initial_seq;
    word_o.state.burst_position = '0;
    word_o.state.ramp_gap       = '0;
    word_o.state.xorshift       = seed_state(table_setup_q.seed);
  end

  // stale and enable of the commit and of the start slot, forwarded from a write in this cycle
  logic hits_choice;
  logic hits_start;

  assign hits_choice = write_go && table_flow_q == choose_flow_i;
  assign hits_start = write_go && table_flow_q == start_slot_flow_q;
  assign stale_o = stale_q[choose_flow_i] || (hits_choice && linked_q[choose_flow_i]);
  assign enabled_o = hits_choice ? table_setup_q.enable : enable_q[choose_flow_i];
  assign start_enabled_o = hits_start ? table_setup_q.enable : enable_q[start_slot_flow_q];

  // a flow the start has not formed yet takes the write from its entry
  logic drop;
  logic unlink;
  logic table_linked;
  logic table_unreached;
  logic enable_now;

  assign drop = choose_i && stale_o;
  assign unlink = drop && !enabled_o;
  assign table_linked = linked_q[table_flow_q];
  assign table_unreached = start_busy && !(start_slot_q && table_flow_q < start_slot_flow_q);
  assign enable_now = write_go && running_i && table_setup_q.enable && !table_linked &&
      !table_unreached;

  // linked, stale and enable bits, each with its own write enables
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
        if (write_go && table_linked) begin
          stale_q[table_flow_q] <= 1'b1;
        end
        if (drop) begin
          stale_q[choose_flow_i] <= 1'b0;
        end
        if (start_slot_q && start_enabled_o) begin
          linked_q[start_slot_flow_q] <= 1'b1;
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
      end else if (write_go) begin
        enable_q[table_flow_q] <= table_setup_q.enable;
      end
    end
  end

  for (genvar index = 0; index < StaleReads; index++) begin : g_stale_read
    assign stale_read_o[index] = stale_q[stale_read_flow_i[index]];
  end

  // numbers given back at stop
  logic [FLOWS_PER_PORT-1:0] give_back;

  always_comb begin
    give_back = linked_q & ~stale_q;
    if (f1_valid_i) begin
      give_back[f1_flow_i] = 1'b0;
    end
    if (enable_pending_q) begin
      give_back[enable_flow_q] = 1'b0;
    end
    if (f2_write_back_i) begin
      give_back[f2_flow_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      given_back_q <= '0;
    end else begin
      if (flush_i) begin
        given_back_q <= given_back_q | give_back;
      end else if (f2_valid_i) begin
        given_back_q[f2_flow_i] <= 1'b0;
      end
      if (write_go) begin
        given_back_q[table_flow_q] <= 1'b0;
      end
      if (sweep_i) begin
        given_back_q[sweep_flow_i] <= 1'b0;
      end
    end
  end

  assign f1_given_back_o = given_back_q[f1_flow_i];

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
      end else if (write_go || read_go) begin
        table_pending_q <= 1'b0;
      end
      if (enable_now) begin
        enable_pending_q <= 1'b1;
      end else if (enable_go_i || flush_i) begin
        enable_pending_q <= 1'b0;
      end
      table_read_q <= read_go;
      table_done_q <= write_go;
    end
  end

  // No write is performed while an enable is pending, so its registers equal the entry.
  always_ff @(posedge clk_i) begin
    if (table_i) begin
      table_write_q <= table_write_i;
      table_flow_q  <= table_flow_i;
      table_setup_q <= table_setup_i;
    end
    if (enable_now) begin
      enable_flow_q    <= table_flow_q;
      enable_base_q    <= enable_base_i;
      enable_offset_q  <= table_setup_q.offset;
      enable_half_q    <= half_o;
      enable_channel_q <= table_setup_q.channel;
      enable_profile_q <= table_setup_q.profile;
    end
  end

  assign enable_pending_o = enable_pending_q;
  assign enable_flow_o    = enable_flow_q;
  assign enable_base_o    = enable_base_q;
  assign enable_offset_o  = enable_offset_q;
  assign enable_half_o    = enable_half_q;
  assign enable_channel_o = enable_channel_q;
  assign enable_profile_o = enable_profile_q;

  always_comb begin
    table_data_o = '0;
    table_data_o[0] = read_data_i.setup.enable;
    table_data_o[3:1] = read_data_i.setup.channel;
    table_data_o[9:4] = read_data_i.setup.profile;
    table_data_o[31:16] = read_data_i.setup.tag;
    table_data_o[WordBits+:SeqBits] = read_data_i.setup.initial_seq;
    table_data_o[2*WordBits+:18] = read_data_i.setup.offset;
    table_data_o[3*WordBits+:32] = read_data_i.setup.seed;
    table_data_o[4*WordBits+:SeqBits] = read_data_i.state.next_seq - SeqBits'(given_back_q[table_flow_q]);
    table_data_o[5*WordBits] = linked_q[table_flow_q];
    if (!table_read_q) begin
      table_data_o = '0;
    end
  end

  assign table_done_o     = table_read_q || table_done_q;
  assign zero_slip_o      = write_go;
  assign zero_slip_flow_o = table_flow_q;

  // the start never meets a commit, and a chosen flow is linked and keeps its number
  `JTG_ASSERT(StartAlone, start_busy |-> !choose_i)
  `JTG_ASSERT(ChosenFlowLinked, choose_i |-> linked_q[choose_flow_i])
  `JTG_ASSERT(TableNotBusy, table_i |-> !table_pending_q)
  `JTG_ASSERT(EnableSoon, enable_pending_q && !start_busy |-> ##[0:4] !enable_pending_q)
  `JTG_ASSERT(EnabledWhilePending, enable_pending_q |-> enable_q[enable_flow_q])
  `JTG_ASSERT(NoDoubleLink, start_slot_q && start_enabled_o |-> !linked_q[start_slot_flow_q])
  `JTG_ASSERT(NoChoiceInFlush, flush_i |-> !choose_i)
  `JTG_ASSERT(ChosenNotGivenBack, choose_i |-> !given_back_q[choose_flow_i])
  `JTG_ASSERT(MatchInStep,
              table_pending_q && f2_valid_i |-> f2_match_q == (table_flow_q == f2_flow_i))

endmodule
