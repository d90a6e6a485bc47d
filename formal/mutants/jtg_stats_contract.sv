// jtg_stats with every receive event mapped onto one the verifier can send:
// an error or misdelivery flag comes with cell_valid. A legal event passes
// unchanged, so two copies equal here are equal on every legal input.
module jtg_stats_contract
  import jtg_pkg::*;
  import jtg_stats_pkg::*;
#(
    parameter int unsigned PORT = 1,
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned FLOWS_PER_PORT = 64
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  time_word_t                       time_i,
    input  time_events_t                     events_i,
    input  logic                             update_valid_i,
    input  stat_update_t                     update_i,
    input  bank_event_t                      bank_event_i,
    input  tx_event_t                        tx_event_i,
    input  rx_event_t                        rx_event_i,
    input  latency_t                         hist_base_i,
    input  logic         [HistShiftBits-1:0] hist_shift_i,
    input  logic                             clear_i,
    output logic                             clear_busy_o,
    input  logic                             snap_others_busy_i,
    output logic                             snap_busy_o,
    output logic                             snap_copying_o,
    output logic                             snap_done_o,
    output logic                             snap_refused_o,
    input  table_req_t                       table_req_i,
    output table_rsp_t                       table_rsp_o
);

  rx_event_t legal_event;

  always_comb begin
    legal_event = rx_event_i;
    legal_event.cell_valid = rx_event_i.cell_valid || rx_event_i.crc_error ||
        rx_event_i.stale || rx_event_i.misdelivered;
  end

  jtg_stats #(
      .PORT          (PORT),
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_stats (
      .clk_i,
      .rst_ni,
      .time_i,
      .events_i,
      .update_valid_i,
      .update_i,
      .bank_event_i,
      .tx_event_i,
      .rx_event_i        (legal_event),
      .hist_base_i,
      .hist_shift_i,
      .clear_i,
      .clear_busy_o,
      .snap_others_busy_i,
      .snap_busy_o,
      .snap_copying_o,
      .snap_done_o,
      .snap_refused_o,
      .table_req_i,
      .table_rsp_o
  );

endmodule
