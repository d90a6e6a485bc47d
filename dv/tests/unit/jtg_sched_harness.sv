module jtg_sched_harness
  import jtg_pkg::*;
#(
    parameter int unsigned PORT = 1,
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned FLOWS_PER_PORT = 64
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      stop_i,
    input  logic                      apply_i,
    input  logic                      init_done_i,
    input  logic [   NumChannels-1:0] credit_ok_i,
    input  logic [   NumChannels-1:0] credit_next_ok_i,
    input  logic                      quiesce_i,
    output logic                      consume_valid_o,
    output logic [   ChannelBits-1:0] consume_channel_o,
    output logic [   NumChannels-1:0] offer_o,
    output logic                      desc_valid_o,
    output logic [              15:0] desc_flow_o,
    output logic [       TagBits-1:0] desc_tag_o,
    output logic [   ChannelBits-1:0] desc_channel_o,
    output logic [       LenBits-1:0] desc_length_o,
    output logic [       SeqBits-1:0] desc_seq_o,
    output logic [     CycleBits-1:0] desc_due_o,
    input  logic                      desc_ready_i,
    input  logic                      accept_valid_i,
    input  logic [              15:0] accept_flow_i,
    input  logic [     CycleBits-1:0] accept_slip_i,
    input  logic [ BeatCountBits-1:0] free_beats_i,
    input  logic                      ports_idle_i,
    output logic [     CycleBits-1:0] run_cycle_o,
    output logic                      start_o,
    output logic                      running_o,
    output logic                      flushing_o,
    output logic                      apply_busy_o,
    output logic                      dropped_o,
    input  logic                      table_valid_i,
    input  logic [               3:0] table_id_i,
    input  logic                      table_write_i,
    input  logic [TableIndexBits-1:0] table_index_i,
    input  logic [ TableDataBits-1:0] table_data_i,
    output logic                      table_done_o,
    output logic                      table_error_o,
    output logic [ TableDataBits-1:0] table_data_o,
    output logic [              31:0] transfers_o,
    output logic [              31:0] drops_o
);

  // the design sees reset from time zero, whatever the random start state
  logic reset_n;
  logic released;

  initial released = 1'b0;

  always @(posedge clk_i) begin
    released <= 1'b1;
  end

  assign reset_n = rst_ni && released;

  time_events_t events;
  desc_commit_t desc;
  desc_store_t desc_store;
  accept_info_t accept;
  tx_event_t tx_event;
  table_req_t table_req;
  table_rsp_t table_rsp;

  assign events = '{start: start_i, stop: stop_i, apply: apply_i, snapshot: 1'b0};
  assign accept = '{flow : accept_flow_i, slip: accept_slip_i};
  assign table_req = '{
          valid: table_valid_i,
          table_id: table_e'(table_id_i),
          write: table_write_i,
          index: table_index_i,
          data: table_data_i
      };

  jtg_sched #(
      .PORT          (PORT),
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (reset_n),
      .time_i           ('0),
      .events_i         (events),
      .init_done_i      (init_done_i),
      .ports_idle_i     (ports_idle_i),
      .credit_ok_i      (credit_ok_i),
      .credit_next_ok_i (credit_next_ok_i),
      .quiesce_i        (quiesce_i),
      .consume_valid_o  (consume_valid_o),
      .consume_channel_o(consume_channel_o),
      .offer_o          (offer_o),
      .desc_valid_o     (desc_valid_o),
      .desc_o           (desc),
      .desc_store_o     (desc_store),
      .desc_ready_i     (desc_ready_i),
      .accept_valid_i   (accept_valid_i),
      .accept_i         (accept),
      .free_beats_i     (free_beats_i),
      .run_cycle_o      (run_cycle_o),
      .start_o          (start_o),
      .running_o        (running_o),
      .flushing_o       (flushing_o),
      .apply_busy_o     (apply_busy_o),
      .tx_event_o       (tx_event),
      .table_req_i      (table_req),
      .table_rsp_o      (table_rsp)
  );

  assign desc_flow_o    = desc.flow;
  // tag, length and sequence follow the transfer by one cycle
  assign desc_tag_o     = desc_store.tag;
  assign desc_channel_o = desc.channel;
  assign desc_length_o  = desc_store.length;
  assign desc_seq_o     = desc_store.seq;
  assign desc_due_o     = desc.due;
  assign dropped_o      = tx_event.dropped;
  assign table_done_o   = table_rsp.done;
  assign table_error_o  = table_rsp.error;
  assign table_data_o   = table_rsp.data;

  // transfers and drops, so a test can let long idle stretches run unobserved
  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      transfers_o <= '0;
      drops_o     <= '0;
    end else begin
      transfers_o <= transfers_o + 32'(desc_valid_o && desc_ready_i);
      drops_o     <= drops_o + 32'(tx_event.dropped);
    end
  end

  logic unused;

  assign unused = ^{tx_event.cell_valid, tx_event.length, tx_event.credit_overflow};

endmodule
