`include "jtg_assert.svh"

module jtg_sched_run
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned SweepCycles = sweep_cycles(FLOWS_PER_PORT),
    localparam int unsigned SweepBits = sweep_bits(FLOWS_PER_PORT)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  time_events_t                     events_i,
    input  logic                             init_done_i,
    input  logic                             ports_idle_i,
    // initialization sweep of the tables
    output logic                             sweep_o,
    output logic         [    SweepBits-2:0] sweep_index_o,
    output logic                             sweep_profiles_o,
    // run state
    input  logic                             start_busy_i,
    output logic                             start_o,
    output logic                             live_o,
    output logic                             commit_live_o,
    output logic                             live_next_o,
    output logic                             clear_o,
    output logic                             form_flush_o,
    output logic                             view_flush_o,
    output logic                             running_o,
    output logic                             flushing_o,
    output cycle_t                           run_cycle_o,
    output logic                             apply_busy_o,
    // table requests by table, and the response of the one addressed
    input  table_req_t                       table_req_i,
    output logic                             table_flow_o,
    output logic                             table_profile_o,
    output logic                             table_slip_o,
    output flow_setup_t                      flow_write_o,
    output profile_t                         profile_write_o,
    input  logic                             flow_done_i,
    input  logic         [TableDataBits-1:0] flow_data_i,
    input  logic                             profile_done_i,
    input  logic                             profile_error_i,
    input  profile_t                         profile_data_i,
    input  logic                             slip_done_i,
    input  logic         [   4*SlipBits-1:0] slip_data_i,
    output table_rsp_t                       table_rsp_o
);

  // initialization sweep
  logic [SweepBits-1:0] sweep_count_q;
  logic sweep;

  assign sweep = sweep_count_q != SweepBits'(SweepCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_count_q <= '0;
    end else if (sweep) begin
      sweep_count_q <= sweep_count_q + 1'b1;
    end
  end

  assign sweep_o          = sweep;
  assign sweep_index_o    = sweep_count_q[SweepBits-2:0];
  assign sweep_profiles_o = sweep && sweep_count_q < SweepBits'(NumProfiles);

  // run state
  run_state_e state_q;
  run_state_e state_d;
  logic [$clog2(FlushDrainCycles+1)-1:0] flush_count_q;
  logic [$clog2(FlushDrainCycles+1)-1:0] flush_count_d;
  logic start;
  logic idle_q;
  logic stopped_q;
  logic live_q;
  logic clear_q;
  logic form_flush_q;
  logic view_flush_q;
  logic commit_live_q;
  logic running_q;
  logic flushing_q;

  assign start = events_i.start && stopped_q && init_done_i && !sweep;

  always_comb begin
    state_d       = state_q;
    flush_count_d = flush_count_q;
    unique case (state_q)
      RunIdle: begin
        if (start) state_d = RunPlace;
      end
      RunPlace, RunLive: begin
        if (events_i.stop) begin
          state_d = RunFinish;
        end else if (state_q == RunPlace && !start_busy_i) begin
          state_d = RunLive;
        end
      end
      RunFinish: begin
        if (idle_q) begin
          state_d       = RunFlush;
          flush_count_d = '0;
        end
      end
      default: begin
        flush_count_d = flush_count_q + 1'b1;
        if (flush_count_q == ($clog2(FlushDrainCycles + 1))'(FlushDrainCycles)) begin
          state_d = RunIdle;
        end
      end
    endcase
  end

  // The state decodes are registered from the next state, so their readers start at a flop. The
  // formation, its placed flag and the commit stage take copies of their own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= RunIdle;
      flush_count_q <= '0;
      stopped_q     <= 1'b1;
      live_q        <= 1'b0;
      commit_live_q <= 1'b0;
      clear_q       <= 1'b0;
      form_flush_q  <= 1'b0;
      view_flush_q  <= 1'b0;
      running_q     <= 1'b0;
      flushing_q    <= 1'b0;
    end else begin
      state_q       <= state_d;
      flush_count_q <= flush_count_d;
      stopped_q     <= state_d == RunIdle;
      live_q        <= state_d == RunPlace || state_d == RunLive;
      commit_live_q <= state_d == RunPlace || state_d == RunLive;
      clear_q       <= state_d == RunFinish || state_d == RunFlush;
      form_flush_q  <= state_d == RunFinish || state_d == RunFlush;
      view_flush_q  <= state_d == RunFinish || state_d == RunFlush;
      running_q     <= state_d != RunIdle;
      flushing_q    <= state_d == RunFlush;
    end
  end

  // The idle of every port is taken only from the second finish cycle on, because a cell
  // committed in the stop cycle reaches the builder's slot only at its end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= ports_idle_i && state_q == RunFinish;
    end
  end

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          ('0)
  ) u_run_cycle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start),
      .count_o(run_cycle_o)
  );

  assign start_o         = start;
  assign live_o          = live_q;
  assign commit_live_o   = commit_live_q;
  assign live_next_o     = start || (live_q && !events_i.stop);
  assign clear_o         = clear_q;
  assign form_flush_o    = form_flush_q;
  assign view_flush_o    = view_flush_q;
  assign running_o       = running_q;
  assign flushing_o      = flushing_q;

  // the shadow refill after an apply is reported busy for NumProfiles cycles
  logic [ProfileBits:0] apply_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_count_q <= '0;
    end else if (events_i.apply) begin
      apply_count_q <= (ProfileBits + 1)'(NumProfiles);
    end else if (apply_count_q != '0) begin
      apply_count_q <= apply_count_q - 1'b1;
    end
  end

  assign apply_busy_o = apply_count_q != '0;

  // table routing
  logic table_unknown_q;
  logic [TableDataBits-1:0] request_data;

  assign request_data = table_req_i.data;
  assign table_flow_o = table_req_i.valid && table_req_i.table_id == TableTxFlow;
  assign table_profile_o = table_req_i.valid && table_req_i.table_id == TableProfile;
  assign table_slip_o = table_req_i.valid && table_req_i.table_id == TableSlip &&
      !table_req_i.write;

  always_comb begin
    profile_write_o.kind     = profile_kind_e'(request_data[2:0]);
    profile_write_o.length   = request_data[24:16];
    profile_write_o.gap_a    = {request_data[2*AxilDataBits+:8], request_data[AxilDataBits+:32]};
    profile_write_o.gap_b    = {request_data[4*AxilDataBits+:8], request_data[3*AxilDataBits+:32]};
    profile_write_o.step     = {request_data[6*AxilDataBits+:8], request_data[5*AxilDataBits+:32]};
    profile_write_o.burst    = request_data[7*AxilDataBits+:16];
    flow_write_o.enable      = request_data[0];
    flow_write_o.channel     = request_data[3:1];
    flow_write_o.profile     = request_data[9:4];
    flow_write_o.tag         = request_data[31:16];
    flow_write_o.initial_seq = request_data[AxilDataBits+:SeqBits];
    flow_write_o.offset      = request_data[2*AxilDataBits+:18];
    flow_write_o.seed        = request_data[3*AxilDataBits+:32];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_unknown_q <= 1'b0;
    end else begin
      table_unknown_q <= table_req_i.valid && !table_flow_o && !table_profile_o && !table_slip_o;
    end
  end

  always_comb begin
    table_rsp_o = '0;
    table_rsp_o.done = flow_done_i || profile_done_i || slip_done_i || table_unknown_q;
    table_rsp_o.error = profile_error_i || table_unknown_q;
    if (flow_done_i) begin
      table_rsp_o.data = flow_data_i;
    end else if (profile_done_i) begin
      table_rsp_o.data[2:0] = profile_data_i.kind;
      table_rsp_o.data[24:16] = profile_data_i.length;
      table_rsp_o.data[AxilDataBits+:32] = profile_data_i.gap_a[31:0];
      table_rsp_o.data[2*AxilDataBits+:8] = profile_data_i.gap_a[GapBits-1:32];
      table_rsp_o.data[3*AxilDataBits+:32] = profile_data_i.gap_b[31:0];
      table_rsp_o.data[4*AxilDataBits+:8] = profile_data_i.gap_b[GapBits-1:32];
      table_rsp_o.data[5*AxilDataBits+:32] = profile_data_i.step[31:0];
      table_rsp_o.data[6*AxilDataBits+:8] = profile_data_i.step[GapBits-1:32];
      table_rsp_o.data[7*AxilDataBits+:16] = profile_data_i.burst;
    end else if (slip_done_i) begin
      table_rsp_o.data[4*SlipBits-1:0] = slip_data_i;
    end
  end

  // unused fields of the shared request
  logic unused;

  assign unused = ^{events_i.snapshot, table_req_i.index, request_data[TableDataBits-1:7*AxilDataBits+16],
                    request_data[7*AxilDataBits-1:6*AxilDataBits+8],
                    request_data[5*AxilDataBits-1:4*AxilDataBits+8],
                    request_data[3*AxilDataBits-1:2*AxilDataBits+8], request_data[15:10]};

  `JTG_ASSERT(StartOnlyWhenIdle, start |-> state_q == RunIdle)
  `JTG_ASSERT(StoppedDecoded, stopped_q == (state_q == RunIdle))
  `JTG_ASSERT(LiveDecoded, live_q == (state_q == RunPlace || state_q == RunLive))
  `JTG_ASSERT(CommitLiveCopy, commit_live_q == live_q)
  `JTG_ASSERT(ClearDecoded, clear_q == (state_q == RunFinish || state_q == RunFlush))
  `JTG_ASSERT(FormFlushCopy, form_flush_q == clear_q)
  `JTG_ASSERT(ViewFlushCopy, view_flush_q == clear_q)
  `JTG_ASSERT(RunningDecoded, running_q == (state_q != RunIdle))
  `JTG_ASSERT(FlushingDecoded, flushing_q == (state_q == RunFlush))
  `JTG_ASSERT_KNOWN(StateKnown, state_q)

endmodule
