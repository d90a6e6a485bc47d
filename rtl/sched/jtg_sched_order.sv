`include "jtg_assert.svh"

module jtg_sched_order
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    // queue registers and the merge of this cycle
    input  logic      [   NumChannels-1:0] wheel_valid_i,
    input  cycle_t    [   NumChannels-1:0] wheel_due_i,
    input  cycle_t    [   NumChannels-1:0] wheel_second_due_i,
    input  logic      [   NumChannels-1:0] wheel_two_i,
    input  cycle_t                         merge_due_i,
    input  cycle_t    [   NumChannels-1:0] late_due_i,
    input  cycle_t    [   NumChannels-1:0] late_second_due_i,
    // pops of the commit of this cycle
    input  logic      [   NumChannels-1:0] pop_wheel_i,
    input  logic      [   NumChannels-1:0] pop_late_i,
    // holding entries, the cell placed now and the cell in F1
    input  cycle_t    [HoldingEntries-1:0] hold_due_i,
    input  cycle_t                         placed_due_i,
    input  cycle_t                         forming_due_i,
    // cell that the formation slot of this cycle places two cycles later
    input  logic                           commit_i,
    input  cycle_t                         commit_due_i,
    input  delta_t                         successor_delta_i,
    input  logic                           successor_paced_i,
    input  cycle_t                         paced_due_i,
    input  cycle_t                         enable_base_i,
    input  logic      [              17:0] enable_offset_i,
    // order of every pair and eligibility, registered
    output item_set_t [    OrderItems-1:0] before_o,
    output item_set_t                      eligible_now_o,
    output item_set_t                      eligible_next_o
);

  // run cycle plus three and plus four
  cycle_t horizon_now;
  cycle_t horizon_next;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(ChoiceLead) + cycle_t'(1))
  ) u_horizon_now (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(horizon_now)
  );

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(ChoiceLead) + cycle_t'(2))
  ) u_horizon_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(horizon_next)
  );

  // dues of the items as they stand two cycles later
  cycle_t [OrderItems-1:0] due;

  always_comb begin
    due = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (pop_wheel_i[channel]) begin
        due[ItemWheel+channel] = wheel_two_i[channel] ? wheel_second_due_i[channel] : merge_due_i;
      end else begin
        due[ItemWheel+channel] = wheel_valid_i[channel] ? wheel_due_i[channel] : merge_due_i;
      end
      due[ItemLate+channel] = pop_late_i[channel] ? late_second_due_i[channel] :
          late_due_i[channel];
    end
    for (int index = 0; index < HoldingEntries; index++) begin
      due[ItemHold+index] = hold_due_i[index];
    end
    due[ItemPlaced]      = placed_due_i;
    due[ItemForming]     = forming_due_i;
    due[ItemReplacement] = commit_due_i;
  end

  // The successor's due is a sum in this cycle, so it is compared as one. A paced successor
  // can be eligible only at due now + 4, so it is compared as that value.
  cycle_t successor_base;
  cycle_t successor_step;
  logic   successor_paced;

  assign successor_paced = commit_i && successor_paced_i;

  always_comb begin
    if (!commit_i) begin
      successor_base = enable_base_i;
      successor_step = cycle_t'(enable_offset_i);
    end else if (successor_paced) begin
      successor_base = horizon_next;
      successor_step = '0;
    end else begin
      successor_base = commit_due_i;
      successor_step = cycle_t'(successor_delta_i);
    end
  end

  item_set_t [OrderItems-1:0] ahead;
  item_set_t eligible_now;
  item_set_t eligible_next;

  always_comb begin
    ahead = '0;
    for (int first = 0; first < OrderItems; first++) begin
      for (int second = first + 1; second < OrderItems; second++) begin
        if (first != ItemSuccessor && second != ItemSuccessor) begin
          ahead[first][second] = cycle_lt(due[first], due[second]);
          ahead[second][first] = !ahead[first][second] && due[first] != due[second];
        end
      end
    end
    for (int other = 0; other < OrderItems; other++) begin
      if (other != ItemSuccessor && other != ItemReplacement) begin
        ahead[ItemSuccessor][other] = sum_lt(successor_base, successor_step, due[other]);
        ahead[other][ItemSuccessor] = !sum_lt(successor_base, successor_step, due[other]) &&
            !sum_eq(successor_base, successor_step, due[other]);
      end
    end
    for (int item = 0; item < OrderItems; item++) begin
      eligible_now[item]  = cycle_le(due[item], horizon_now);
      eligible_next[item] = cycle_le(due[item], horizon_next);
    end
    eligible_now[ItemSuccessor]   = 1'b0;
    eligible_now[ItemReplacement] = 1'b0;
    if (successor_paced) begin
      eligible_next[ItemSuccessor] = cycle_le(paced_due_i, horizon_next);
    end else begin
      eligible_next[ItemSuccessor] = sum_lt(successor_base, successor_step, horizon_next) ||
          sum_eq(successor_base, successor_step, horizon_next);
    end
  end

  // order bits are data, every cycle overwrites them
  always_ff @(posedge clk_i) begin
    before_o        <= ahead;
    eligible_now_o  <= eligible_now;
    eligible_next_o <= eligible_next;
  end

  // a paced successor is due four cycles after its commit at the earliest
  `JTG_ASSERT(PacedDueAhead, successor_paced |-> !cycle_lt(paced_due_i, horizon_next))

endmodule
