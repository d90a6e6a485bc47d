`include "jtg_assert.svh"

module jtg_sched_links #(
    parameter int unsigned FLOWS = 512,
    parameter int unsigned WRITES = 4,
    parameter int unsigned READS = 2,
    localparam int unsigned FlowBits = $clog2(FLOWS)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [WRITES-1:0]               write_i,
    input  logic [WRITES-1:0][FlowBits-1:0] write_flow_i,
    input  logic [WRITES-1:0][FlowBits-1:0] write_next_i,
    input  logic [ READS-1:0][FlowBits-1:0] read_flow_i,
    output logic [ READS-1:0][FlowBits-1:0] read_next_o
);

  // write requests, decoded in the cycle after they arrive
  logic [WRITES-1:0] write_q;
  logic [WRITES-1:0][FlowBits-1:0] write_flow_q;
  logic [WRITES-1:0][FlowBits-1:0] write_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_flow_q <= write_flow_i;
    write_next_q <= write_next_i;
  end

  // List contents are data, so they are not reset. At most one port writes an entry in a
  // cycle, so the written value is an or of the hitting ports rather than a priority chain.
  logic [FlowBits-1:0] next_q[FLOWS];
  logic [FlowBits-1:0] next_d[FLOWS];

  for (genvar flow = 0; flow < FLOWS; flow ++) begin : g_entry
    logic                hit;
    logic [FlowBits-1:0] value;

    always_comb begin
      hit   = 1'b0;
      value = '0;
      for (int port = 0; port < WRITES; port++) begin
        if (write_q[port] && write_flow_q[port] == FlowBits'(flow)) begin
          hit   = 1'b1;
          value = value | write_next_q[port];
        end
      end
    end

    assign next_d[flow] = hit ? value : next_q[flow];

    always_ff @(posedge clk_i) begin
      if (hit) begin
        next_q[flow] <= value;
      end
    end
  end

  // Reads select from the entries' next values, so a write requested in the cycle before is
  // seen as if the array had taken it then. The read address keeps its one multiplexer.
  for (genvar port = 0; port < READS; port++) begin : g_read
    assign read_next_o[port] = next_d[read_flow_i[port]];
  end

  // two ports never write the same entry in one cycle
  for (genvar first = 0; first < WRITES; first++) begin : g_unique
    for (genvar second = first + 1; second < WRITES; second++) begin : g_pair
      `JTG_ASSERT(
          SingleWriter,
          !(write_i[first] && write_i[second] && write_flow_i[first] == write_flow_i[second]))
    end
  end
  `JTG_ASSERT_KNOWN(WritesKnown, write_i)

endmodule
