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
  localparam cycle_t LoadValue = run_start_cycle(FLOWS_PER_PORT) + LEAD;
  localparam logic [PaddedBits-1:0] LeadPadded = PaddedBits'(LEAD);
  localparam logic [PaddedBits-1:0] LoadPadded = PaddedBits'(LoadValue);

  // Each segment counts when every segment below it is all ones, so no carry runs through more
  // than one segment.
  logic [PaddedBits-1:0] count_q;
  logic [Segments-1:0] segment_full;
  logic [Segments-1:0] segment_step;

  always_comb begin
    logic below_full;
    below_full = 1'b1;
    for (int segment = 0; segment < Segments; segment++) begin
      segment_full[segment] = &count_q[segment*SegmentBits+:SegmentBits];
      segment_step[segment] = below_full;
      below_full = below_full && segment_full[segment];
    end
  end

  for (genvar segment = 0; segment < Segments; segment++) begin : g_segment
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[segment*SegmentBits+:SegmentBits] <= LeadPadded[segment*SegmentBits+:SegmentBits];
      end else if (start_i) begin
        count_q[segment*SegmentBits+:SegmentBits] <= LoadPadded[segment*SegmentBits+:SegmentBits];
      end else if (segment_step[segment]) begin
        count_q[segment*SegmentBits+:SegmentBits] <= count_q[segment*SegmentBits+:SegmentBits] + 1'b1;
      end
    end
  end

  assign count_o = count_q[CycleBits-1:0];

  `JTG_ASSERT_KNOWN(CountKnown, count_o)

endmodule
