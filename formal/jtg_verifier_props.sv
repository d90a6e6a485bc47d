`include "jtg_props.svh"

module jtg_verifier_props
  import jtg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       init_done_i,
    input time_word_t time_i,
    input logic       record_valid_o,
    input rx_record_t record_o,
    input rx_event_t  rx_event_o
);

  `JTG_FORMAL_RESET

  logic   running_q;
  logic   ready_q;
  logic   record_q;
  cycle_t cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      record_q  <= 1'b0;
    end else begin
      running_q <= 1'b1;
      record_q  <= record_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    cycle_q <= time_i.cycle;
    ready_q <= init_done_i;
  end

  // time base and initialization flag
  `JTG_REQUIRE(CycleCounts, !running_q || (time_i.cycle == cycle_q + 1'b1))
  `JTG_REQUIRE(InitStaysDone, !running_q || !ready_q || init_done_i)

  // record timing the slow path relies on, for beats at any spacing
  `JTG_PROVE(RecordAtDelay,
             !record_valid_o || ((time_i.cycle - record_o.arrival_cycle) == cycle_t'(RecordDelay)))
  `JTG_PROVE(EventAtDelay,
             !rx_event_o.cell_valid ||
             ((time_i.cycle - rx_event_o.arrival_cycle) == cycle_t'(RecordDelay)))
  `JTG_PROVE(RecordsApart, !(record_valid_o && record_q))

endmodule

bind jtg_verifier jtg_verifier_props u_verifier_props (.*);
