`include "jtg_assert.svh"

module jtg_builder_verifier_harness
  import jtg_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned FLOWS_PER_PORT = 64
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [ 7:0] port_o,
    output logic [ 7:0] num_ports_o,
    output logic [15:0] flows_per_port_o,

    // time base stand-in
    input  time_t  inc_i,
    input  logic   step_i,
    input  time_t  step_value_i,
    input  logic   running_i,
    input  cycle_t run_base_i,
    input  logic   aligned_i,
    output cycle_t time_cycle_o,
    output time_t  time_now_o,
    output epoch_t time_epoch_o,
    output time_t  step_newest_o,
    output time_t  step_middle_o,
    output time_t  step_oldest_o,
    input  time_t  tx_corr_i,
    input  time_t  rx_corr_i,

    // descriptor
    input  logic             desc_valid_i,
    input  logic      [15:0] desc_flow_i,
    input  channel_t         desc_channel_i,
    input  cycle_t           desc_due_i,
    input  tag_t             store_tag_i,
    input  cell_len_t        store_length_i,
    input  seq_t             store_seq_i,
    output logic             desc_ready_o,

    // transmitter
    output logic   [         BeatBits-1:0] tx_tdata_o,
    output logic   [         KeepBits-1:0] tx_tkeep_o,
    output logic                           tx_tlast_o,
    output logic                           tx_tvalid_o,
    input  logic                           tx_tready_i,
    output logic                           accept_valid_o,
    output logic   [                 15:0] accept_flow_o,
    output cycle_t                         accept_slip_o,
    output logic   [    BeatCountBits-1:0] free_beats_o,
    output logic                           idle_o,
    output logic   [$bits(tx_event_t)-1:0] tx_event_o,

    // receiver
    input  logic                          init_done_i,
    input  logic [          BeatBits-1:0] rx_tdata_i,
    input  logic [          KeepBits-1:0] rx_tkeep_i,
    input  logic                          rx_tlast_i,
    input  logic                          rx_tvalid_i,
    output logic                          rx_tready_o,
    output logic                          record_valid_o,
    output logic [$bits(rx_record_t)-1:0] record_o,
    output logic [ $bits(rx_event_t)-1:0] rx_event_o
);

  // The simulator may see a clock edge at time zero from the random initial
  // state, so the units stay in reset until the testbench has pulsed rst_ni.
  logic         armed = 1'b0;
  logic         rst_n;

  time_word_t   time_q;
  time_word_t   ahead_q;
  time_t        steps_q      [StepHistory];
  time_t        ahead_steps_q[StepHistory];
  desc_commit_t desc;
  desc_store_t  desc_store;
  cycle_t       run_cycle;
  accept_info_t accept;
  tx_event_t    tx_event;
  rx_record_t   record;
  rx_event_t    rx_event;

  always @(negedge rst_ni) armed <= 1'b1;
  assign rst_n = rst_ni && armed;

  assign port_o = 8'(PORT);
  assign num_ports_o = 8'(NUM_PORTS);
  assign flows_per_port_o = 16'(FLOWS_PER_PORT);

  // time base stand-in: a step requested in cycle n is applied in cycle n + 1
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      time_q  <= '0;
      ahead_q <= '{epoch: '0, now: '0, cycle: cycle_t'(1)};
      for (int unsigned i = 0; i < StepHistory; i++) begin
        steps_q[i] <= '0;
        ahead_steps_q[i] <= '0;
      end
    end else begin
      time_q <= ahead_q;
      steps_q <= ahead_steps_q;
      ahead_q.cycle <= ahead_q.cycle + 1'b1;
      ahead_q.now <= ahead_q.now + inc_i + (step_i ? step_value_i : '0);
      if (step_i) begin
        ahead_q.epoch <= ahead_q.epoch + 1'b1;
        ahead_steps_q[0] <= step_value_i;
        ahead_steps_q[1] <= ahead_steps_q[0];
        ahead_steps_q[2] <= ahead_steps_q[1];
      end
    end
  end

  assign time_cycle_o = time_q.cycle;
  assign time_now_o = time_q.now;
  assign time_epoch_o = time_q.epoch;
  assign step_newest_o = steps_q[0];
  assign step_middle_o = steps_q[1];
  assign step_oldest_o = steps_q[2];

  always_comb begin
    desc.flow = desc_flow_i;
    desc.channel = desc_channel_i;
    desc.due = desc_due_i;
    desc_store.tag = store_tag_i;
    desc_store.length = store_length_i;
    desc_store.seq = store_seq_i;
  end

  // run cycles from a chosen base, to cross 2^47 and 2^48
  assign run_cycle = time_q.cycle + run_base_i;

  jtg_builder #(
      .PORT          (PORT),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_builder (
      .clk_i,
      .rst_ni      (rst_n),
      .time_i      (time_q),
      .time_ahead_i(ahead_q),
      .tx_corr_i,
      .start_i     (1'b0),
      .running_i,
      .desc_valid_i,
      .desc_i      (desc),
      .desc_store_i(desc_store),
      .desc_ready_o,
      .tx_tdata_o,
      .tx_tkeep_o,
      .tx_tlast_o,
      .tx_tvalid_o,
      .tx_tready_i,
      .accept_valid_o,
      .accept_o    (accept),
      .free_beats_o,
      .idle_o,
      .tx_event_o  (tx_event)
  );

  // builder copies, once the testbench has deposited them
  `JTG_ASSERT_CLK(RunCycleAligned, !aligned_i || u_builder.run_cycle == run_cycle, clk_i, rst_n)
  `JTG_ASSERT_CLK(DueLimitAligned, !aligned_i || u_builder.due_limit_q == run_cycle + cycle_t'(2),
                  clk_i, rst_n)

  assign accept_flow_o = accept.flow;
  assign accept_slip_o = accept.slip;
  assign tx_event_o = tx_event;

  jtg_verifier #(
      .PORT          (PORT),
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_verifier (
      .clk_i,
      .rst_ni        (rst_n),
      .init_done_i,
      .time_i        (time_q),
      .step_history_i(steps_q),
      .rx_corr_i,
      .rx_tdata_i,
      .rx_tkeep_i,
      .rx_tlast_i,
      .rx_tvalid_i,
      .rx_tready_o,
      .record_valid_o,
      .record_o      (record),
      .rx_event_o    (rx_event)
  );

  assign record_o   = record;
  assign rx_event_o = rx_event;

endmodule
