`include "jtg_assert.svh"

module jtg_sched_hold
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               clear_i,
    // cell placed into the holding set this cycle
    input  logic                                               place_i,
    input  logic      [      FlowBits-1:0]                     place_flow_i,
    input  channel_t                                           place_channel_i,
    input  logic      [   NumChannels-1:0]                     place_channel_hot_i,
    input  cycle_t                                             place_due_i,
    // movers of this cycle, the entries and the cell placed now
    input  hold_set_t                                          move_i,
    // stale bits read now for the entries and the cell placed now
    input  hold_set_t                                          stale_i,
    // entries
    output logic      [HoldingEntries-1:0]                     valid_o,
    output logic      [HoldingEntries-1:0][      FlowBits-1:0] flow_o,
    output channel_t  [HoldingEntries-1:0]                     channel_o,
    output logic      [HoldingEntries-1:0][   NumChannels-1:0] channel_hot_o,
    output cycle_t    [HoldingEntries-1:0]                     due_o,
    // entry placed before each other entry, and the entry a placement takes
    output logic      [HoldingEntries-1:0][HoldingEntries-1:0] older_o,
    output logic      [HoldingEntries-1:0]                     free_o,
    output logic      [HoldingEntries-1:0]                     stale_o
);

  logic [HoldingEntries-1:0] valid_q;
  logic [HoldingEntries-1:0][FlowBits-1:0] flow_q;
  channel_t [HoldingEntries-1:0] channel_q;
  logic [HoldingEntries-1:0][NumChannels-1:0] channel_hot_q;
  cycle_t [HoldingEntries-1:0] due_q;
  logic [HoldingEntries-1:0][HoldingEntries-1:0] older_q;
  logic [HoldingEntries-1:0] stale_q;

  // A placed cell that stays takes the lowest entry free at the start of the cycle, never one
  // that a move frees, so the order stage knows its entry from the valid bits alone.
  logic [HoldingEntries-1:0] free;
  logic [HoldingEntries-1:0] insert;
  logic stays;

  assign stays = place_i && !move_i[HoldingEntries];

  always_comb begin
    free = '0;
    for (int index = HoldingEntries - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        free = '0;
        free[index] = 1'b1;
      end
    end
  end

  assign insert = stays ? free : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~move_i[HoldingEntries-1:0]) | insert;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < HoldingEntries; index++) begin
      stale_q[index] <= insert[index] ? stale_i[HoldingEntries] : stale_i[index];
      if (insert[index]) begin
        flow_q[index]        <= place_flow_i;
        channel_q[index]     <= place_channel_i;
        channel_hot_q[index] <= place_channel_hot_i;
        due_q[index]         <= place_due_i;
        for (int other = 0; other < HoldingEntries; other++) begin
          older_q[index][other] <= 1'b0;
          older_q[other][index] <= (other != index);
        end
      end
    end
  end

  assign valid_o       = valid_q;
  assign flow_o        = flow_q;
  assign channel_o     = channel_q;
  assign channel_hot_o = channel_hot_q;
  assign due_o         = due_q;
  assign older_o       = older_q;
  assign free_o        = free;
  assign stale_o       = stale_q;

  // at most five entries held at the end of a cycle, and only present cells move
  `JTG_ASSERT(HoldingRoom, !(&valid_q))
  `JTG_ASSERT(MoversPresent, (move_i[HoldingEntries-1:0] & ~valid_q) == '0)
  `JTG_ASSERT(PlacedMoverPresent, move_i[HoldingEntries] |-> place_i)

  for (genvar index = 0; index < HoldingEntries; index++) begin : g_check
    `JTG_ASSERT(ChannelHot,
                valid_q[index] |-> channel_hot_q[index] == NumChannels'(1) << channel_q[index])
  end

endmodule
