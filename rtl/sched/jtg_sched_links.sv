`include "jtg_assert.svh"

module jtg_sched_links #(
    parameter int unsigned FLOWS = 512,
    parameter int unsigned WRITES = 4,
    parameter int unsigned READS = 2,
    parameter int unsigned CLEARS = 2,
    localparam int unsigned FlowBits = $clog2(FLOWS)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic [WRITES-1:0]               write_i,
    input  logic [WRITES-1:0][FlowBits-1:0] write_flow_i,
    input  logic [WRITES-1:0][FlowBits-1:0] write_next_i,
    input  logic [WRITES-1:0]               write_live_i,
    // link flags of cells that leave their list
    input  logic [CLEARS-1:0]               unlink_i,
    input  logic [CLEARS-1:0][FlowBits-1:0] unlink_flow_i,
    input  logic [ READS-1:0][FlowBits-1:0] read_flow_i,
    output logic [ READS-1:0][FlowBits-1:0] read_next_o,
    // the entry whose live link names the flow
    input  logic [FlowBits-1:0]             search_flow_i,
    output logic                            search_hit_o,
    output logic [FlowBits-1:0]             search_prev_o
);

  // write and unlink requests, decoded in the cycle after they arrive
  logic [WRITES-1:0] write_q;
  logic [WRITES-1:0][FlowBits-1:0] write_flow_q;
  logic [WRITES-1:0][FlowBits-1:0] write_next_q;
  logic [WRITES-1:0] write_live_q;
  logic [CLEARS-1:0] unlink_q;
  logic [CLEARS-1:0][FlowBits-1:0] unlink_flow_q;
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q  <= '0;
      unlink_q <= '0;
      clear_q  <= 1'b1;
    end else begin
      write_q  <= write_i;
      unlink_q <= unlink_i;
      clear_q  <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_flow_q  <= write_flow_i;
    write_next_q  <= write_next_i;
    write_live_q  <= write_live_i;
    unlink_flow_q <= unlink_flow_i;
  end

  // List contents are data, so they are not reset. At most one port writes an entry in a
  // cycle, so the written value is an or of the hitting ports rather than a priority chain.
  // The link flags are control: reset and the clear drop them all, and an unlink of an entry
  // wins over a write of it, which only a merge or move behind a purged tail makes.
  logic [FlowBits-1:0] next_q[FLOWS];
  logic [FlowBits-1:0] next_d[FLOWS];
  logic [FLOWS-1:0] link_q;
  logic [FLOWS-1:0] link_d;
  logic [FLOWS-1:0] names;

  for (genvar flow = 0; flow < FLOWS; flow ++) begin : g_entry
    logic                hit;
    logic                live;
    logic                dead;
    logic [FlowBits-1:0] value;

    always_comb begin
      hit   = 1'b0;
      live  = 1'b0;
      value = '0;
      for (int port = 0; port < WRITES; port++) begin
        if (write_q[port] && write_flow_q[port] == FlowBits'(flow)) begin
          hit   = 1'b1;
          live  = live | write_live_q[port];
          value = value | write_next_q[port];
        end
      end
      dead = clear_q;
      for (int port = 0; port < CLEARS; port++) begin
        if (unlink_q[port] && unlink_flow_q[port] == FlowBits'(flow)) begin
          dead = 1'b1;
        end
      end
    end

    assign next_d[flow] = hit ? value : next_q[flow];
    assign link_d[flow] = !dead && (hit ? live : link_q[flow]);
    assign names[flow]  = link_d[flow] && next_d[flow] == search_flow_i;

    always_ff @(posedge clk_i) begin
      if (hit) begin
        next_q[flow] <= value;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[flow] <= 1'b0;
      end else begin
        link_q[flow] <= link_d[flow];
      end
    end
  end

  // Reads select from the entries' next values, so a write requested in the cycle before is
  // seen as if the array had taken it then. The read address keeps its one multiplexer.
  for (genvar port = 0; port < READS; port++) begin : g_read
    assign read_next_o[port] = next_d[read_flow_i[port]];
  end

  // one live link at most names a cell, so the hit is an or of the entry indices
  always_comb begin
    search_prev_o = '0;
    for (int flow = 0; flow < FLOWS; flow++) begin
      if (names[flow]) begin
        search_prev_o = search_prev_o | FlowBits'(flow);
      end
    end
  end

  assign search_hit_o = |names;

  // two ports never write the same entry in one cycle
  for (genvar first = 0; first < WRITES; first++) begin : g_unique
    for (genvar second = first + 1; second < WRITES; second++) begin : g_pair
      `JTG_ASSERT(
          SingleWriter,
          !(write_i[first] && write_i[second] && write_flow_i[first] == write_flow_i[second]))
    end
  end
  `JTG_ASSERT(OneLiveLink, $onehot0(names))
  `JTG_ASSERT_KNOWN(WritesKnown, write_i)
  `JTG_ASSERT_KNOWN(UnlinksKnown, unlink_i)

endmodule
