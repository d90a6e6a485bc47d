`include "jtg_assert.svh"

module jtg_run_cycle
  import jtg_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    parameter cycle_t      LEAD           = '0
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   start_i,
    output cycle_t count_o
);

  localparam cycle_t LoadValue = run_start_cycle(FLOWS_PER_PORT) + LEAD;

  cycle_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= LEAD;
    end else begin
      count_q <= start_i ? LoadValue : count_q + 1'b1;
    end
  end

  assign count_o = count_q;

  `JTG_ASSERT_KNOWN(CountKnown, count_q)

endmodule
