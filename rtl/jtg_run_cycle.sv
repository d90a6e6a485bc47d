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

  localparam int unsigned SegmentBits = 12;
  localparam int unsigned Segments = (CycleBits + SegmentBits - 1) / SegmentBits;
  localparam int unsigned PaddedBits = Segments * SegmentBits;

  typedef logic [SegmentBits-1:0] segment_t;
  typedef logic [PaddedBits-1:0] padded_t;
  typedef logic [Segments-1:0] steps_t;

  // segment k counts in the next cycle when every segment below it is all ones
  function automatic steps_t steps_of(padded_t value);
    steps_t steps;
    steps[0] = 1'b1;
    for (int segment = 1; segment < Segments; segment++) begin
      steps[segment] = steps[segment-1] && &value[(segment-1)*SegmentBits+:SegmentBits];
    end
    return steps;
  endfunction

  localparam padded_t LeadPadded = PaddedBits'(LEAD);
  localparam padded_t LoadPadded = PaddedBits'(run_start_cycle(FLOWS_PER_PORT) + LEAD);
  localparam steps_t LeadSteps = steps_of(LeadPadded);
  localparam steps_t LoadSteps = steps_of(LoadPadded);

  `JTG_ASSERT_STATIC(SegmentsAboveLowest, Segments > 1)

  // The carries into the segments are registered, so no carry runs through more than one
  // segment. The lowest segment counts in every cycle, so its carry is a constant. The output is
  // a register of its own, so the consumers' fanout stays off the count.
  padded_t count_q;
  padded_t count_d;
  steps_t step;
  logic [Segments-1:1] carry_q;
  logic [Segments-1:1] carry_d;
  padded_t out_q;

  assign step = {carry_q, 1'b1};

  always_comb begin
    logic below_full;
    for (int segment = 0; segment < Segments; segment++) begin
      count_d[segment*SegmentBits+:SegmentBits] = count_q[segment*SegmentBits+:SegmentBits] +
          segment_t'(step[segment]);
    end
    below_full = 1'b1;
    for (int segment = 0; segment < Segments - 1; segment++) begin
      below_full = below_full && (step[segment] ?
          count_q[segment*SegmentBits+:SegmentBits] == segment_t'('1) - 1'b1 :
          &count_q[segment*SegmentBits+:SegmentBits]);
      carry_d[segment+1] = below_full;
    end
    if (start_i) begin
      count_d = LoadPadded;
      carry_d = LoadSteps[Segments-1:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= LeadPadded;
      carry_q <= LeadSteps[Segments-1:1];
      out_q   <= LeadPadded;
    end else begin
      count_q <= count_d;
      carry_q <= carry_d;
      out_q   <= count_d;
    end
  end

  assign count_o = out_q[CycleBits-1:0];

  `JTG_ASSERT(StepsMatchCount, step == steps_of(count_q))
  `JTG_ASSERT(OutputMatchesCount, out_q == count_q)

endmodule
