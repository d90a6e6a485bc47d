// Interface rules that an equivalence proof of a mutant assumes, checked in
// the coverage builds of the top-level tests.

`include "jtg_assert.svh"

module jtg_stats_rx_rule
  import jtg_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input rx_event_t rx_event_i
);

  // a flag of a classified cell comes with cell_valid
  `JTG_ASSERT(
      RxFlagWithCell,
      (rx_event_i.crc_error || rx_event_i.stale || rx_event_i.misdelivered) |-> rx_event_i.cell_valid)

endmodule

bind jtg_stats jtg_stats_rx_rule u_rx_rule (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rx_event_i(rx_event_i)
);

module jtg_sched_form_profile_rule (
    input logic clk_i,
    input logic rst_ni,
    input logic profile_read_i,
    input logic f1_valid_i,
    input logic place_i,
    input logic write_back_i
);

  // the profile is taken in F1 and carried by F2, which places and writes back
  `JTG_ASSERT(ProfileAfterRead, f1_valid_i |-> $past(profile_read_i))
  `JTG_ASSERT(PlaceAfterProfile, place_i |-> $past(f1_valid_i))
  `JTG_ASSERT(WriteBackAfterProfile, write_back_i |-> $past(f1_valid_i))

endmodule

bind jtg_sched_form jtg_sched_form_profile_rule u_profile_rule (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .profile_read_i(profile_read_o),
    .f1_valid_i    (f1_valid_q),
    .place_i       (place_o),
    .write_back_i  (f2_valid_q)
);
