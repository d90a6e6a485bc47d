`include "jtg_assert.svh"

module jtg_stats_intake
  import jtg_pkg::*;
  import jtg_stats_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // updates from the checker bank
    input  logic                       update_valid_i,
    input  logic        [FlowBits-1:0] update_flow_i,
    input  flow_delta_t                update_delta_i,
    input  logic                       update_post_i,
    output logic                       update_hold_o,
    // users of reserved slots
    input  logic                       epoch_i,
    input  logic                       table_wait_i,
    input  logic                       sweep_wait_i,
    input  logic                       wipe_wait_i,
    output logic                       slot_claimed_o,
    output logic                       table_first_o,
    // update into stage 0
    output logic                       op_valid_o,
    output logic        [FlowBits-1:0] op_flow_o,
    output flow_delta_t                op_delta_o,
    output logic                       op_post_o,
    output logic                       holds_pre_o
);

  typedef struct packed {
    logic [FlowBits-1:0] flow;
    flow_delta_t               delta;
    logic                      post;
    logic                      epoch;
  } entry_t;

  localparam int unsigned CountBits = $clog2(DisplacedEntries + 1);
  localparam logic [CountBits-1:0] HoldCount = CountBits'(DisplacedHold);

  logic [FrameBits-1:0] frame_q;
  logic claimed_q;
  logic table_first_q;
  logic [CountBits-1:0] stored_q;
  logic hold_q;

  entry_t entry;
  entry_t head;
  logic head_valid;
  logic queue_empty;
  logic queue_full;
  logic direct;
  logic push;
  logic pop;
  logic head_post;

  // reserved slots
  // The claim is registered in the last cycle of the frame before, so a user
  // that turns up in the reserved cycle itself waits for the next frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q       <= '0;
      claimed_q     <= 1'b0;
      table_first_q <= 1'b0;
    end else begin
      frame_q <= frame_q + 1'b1;
      claimed_q     <= (frame_q[FrameSlotBits-1:0] == '1) &&
          (table_wait_i || sweep_wait_i || wipe_wait_i);
      table_first_q <= (frame_q == '1);
    end
  end

  // displaced-update queue
  // Once the queue holds an entry, every update joins its tail to keep the
  // arrival order.
  assign entry.flow = update_flow_i;
  assign entry.delta = update_delta_i;
  assign entry.post = update_post_i;
  assign entry.epoch = epoch_i;

  assign direct = update_valid_i && queue_empty && !claimed_q;
  assign push = update_valid_i && !direct;
  assign pop = head_valid && !claimed_q;

  jtg_checker_queue #(
      .DEPTH(DisplacedDepth),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_data_i (entry),
      .full_o      (queue_full),
      .pop_i       (pop),
      .head_valid_o(head_valid),
      .head_data_o (head),
      .empty_o     (queue_empty)
  );

  // a queued post mark is stale once a later snapshot has flipped the epoch
  assign head_post = head.post && (head.epoch == epoch_i);

  // occupancy and hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      hold_q   <= 1'b0;
    end else begin
      if (push && !pop) begin
        stored_q <= stored_q + 1'b1;
      end else if (pop && !push) begin
        stored_q <= stored_q - 1'b1;
      end
      hold_q <= (stored_q >= HoldCount);
    end
  end

  assign update_hold_o = hold_q;

  // stage 0
  assign op_valid_o = direct || pop;
  assign op_flow_o = pop ? head.flow : update_flow_i;
  assign op_delta_o = pop ? head.delta : update_delta_i;
  assign op_post_o = pop ? head_post : update_post_i;
  assign holds_pre_o = (push && !update_post_i) || (!queue_empty && !(head_valid && head_post));

  assign slot_claimed_o = claimed_q;
  assign table_first_o = table_first_q;

  `JTG_ASSERT_STATIC(HoldLeavesRoom, DisplacedHold + DisplacedLate <= DisplacedEntries)
  `JTG_ASSERT(NoUpdateLost, push |-> !queue_full)
  `JTG_ASSERT(StoredInRange, stored_q <= CountBits'(DisplacedEntries))
  `JTG_ASSERT(EmptyAgrees, queue_empty == (stored_q == '0))
  `JTG_ASSERT_KNOWN(ClaimKnown, claimed_q)

endmodule
