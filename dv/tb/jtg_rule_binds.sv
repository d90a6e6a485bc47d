// Interface rules that an equivalence proof of a mutant assumes, checked in
// the coverage builds of the top-level tests.

module jtg_stats_rx_rule
  import jtg_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input rx_event_t rx_event_i
);

  // a flag of a classified cell comes with cell_valid
  rx_flag_with_cell: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rx_event_i.crc_error || rx_event_i.stale || rx_event_i.misdelivered) |->
      rx_event_i.cell_valid);

endmodule

bind jtg_stats jtg_stats_rx_rule u_rx_rule (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rx_event_i(rx_event_i)
);
