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
    // queue that the selection names, popped by a commit of this cycle
    input  logic      [   NumChannels-1:0] sel_wheel_i,
    input  logic      [   NumChannels-1:0] sel_late_i,
    // holding entries, the entry a placement takes, the cell placed now and the cell in F1
    input  cycle_t    [HoldingEntries-1:0] hold_due_i,
    input  logic      [HoldingEntries-1:0] hold_free_i,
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
    output item_set_t [    OrderItems-1:0] before_move_o,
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

  // Items as they stand two cycles later. The commit of this cycle arrives late and changes
  // only the popped head and the formation slot's first cell, so both outcomes are compared
  // from registers and the commit picks one in front of the registers. The entry that a
  // placement takes and the popped head are also known only after some logic, so every compare
  // is made on register values and those two pick among the results.

  // register values of the items without a pop, and the popped head's next due
  cycle_t [OrderItems-1:0] due;
  item_set_t popped;
  cycle_t popped_due;

  always_comb begin
    due = '0;
    popped = '0;
    popped_due = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      due[ItemWheel+channel] = wheel_valid_i[channel] ? wheel_due_i[channel] : merge_due_i;
      due[ItemLate+channel] = late_due_i[channel];
      popped[ItemWheel+channel] = sel_wheel_i[channel];
      popped[ItemLate+channel] = sel_late_i[channel];
      if (sel_wheel_i[channel]) begin
        popped_due = wheel_two_i[channel] ? wheel_second_due_i[channel] : merge_due_i;
      end
      if (sel_late_i[channel]) begin
        popped_due = late_second_due_i[channel];
      end
    end
    for (int index = 0; index < HoldingEntries; index++) begin
      due[ItemHold+index] = hold_due_i[index];
    end
    due[ItemPlaced]      = placed_due_i;
    due[ItemForming]     = forming_due_i;
    due[ItemReplacement] = commit_due_i;
  end

  // the entry that a placement takes carries the placed cell's results
  function automatic item_set_t placed_in_entry(item_set_t bits, logic [HoldingEntries-1:0] free);
    item_set_t moved;
    moved = bits;
    for (int index = 0; index < HoldingEntries; index++) begin
      if (free[index]) moved[ItemHold+index] = bits[ItemPlaced];
    end
    return moved;
  endfunction

  // The first slot cell is a sum in this cycle, so it is compared as one: the enabled cell
  // without a commit, the successor with one. A paced successor can be eligible only at due
  // now + 4, so it is compared as that value.
  cycle_t successor_base;
  cycle_t successor_step;

  assign successor_base = successor_paced_i ? horizon_next : commit_due_i;
  assign successor_step = successor_paced_i ? '0 : cycle_t'(successor_delta_i);

  // compares of register values
  item_set_t [OrderItems-1:0] pair_ahead;
  item_set_t popped_ahead_raw;
  item_set_t popped_behind_raw;
  item_set_t enabled_ahead_raw;
  item_set_t enabled_behind_raw;
  item_set_t successor_ahead_raw;
  item_set_t successor_behind_raw;
  logic successor_before_popped;
  logic popped_before_successor;

  always_comb begin
    pair_ahead = '0;
    popped_ahead_raw = '0;
    popped_behind_raw = '0;
    enabled_ahead_raw = '0;
    enabled_behind_raw = '0;
    successor_ahead_raw = '0;
    successor_behind_raw = '0;
    for (int first = 0; first < OrderItems; first++) begin
      for (int second = first + 1; second < OrderItems; second++) begin
        if (first != ItemSuccessor && second != ItemSuccessor) begin
          pair_ahead[first][second] = cycle_lt(due[first], due[second]);
          pair_ahead[second][first] = !pair_ahead[first][second] && due[first] != due[second];
        end
      end
    end
    for (int other = 0; other < OrderItems; other++) begin
      if (other != ItemSuccessor) begin
        popped_ahead_raw[other]  = cycle_lt(popped_due, due[other]);
        popped_behind_raw[other] = !popped_ahead_raw[other] && popped_due != due[other];
      end
      if (other != ItemSuccessor && other != ItemReplacement) begin
        enabled_ahead_raw[other] = sum_lt(enable_base_i, cycle_t'(enable_offset_i), due[other]);
        enabled_behind_raw[other] = !enabled_ahead_raw[other] &&
            !sum_eq(enable_base_i, cycle_t'(enable_offset_i), due[other]);
        successor_ahead_raw[other] = sum_lt(successor_base, successor_step, due[other]);
        successor_behind_raw[other] = !successor_ahead_raw[other] &&
            !sum_eq(successor_base, successor_step, due[other]);
      end
    end
  end

  assign successor_before_popped = sum_lt(successor_base, successor_step, popped_due);
  assign popped_before_successor = !successor_before_popped && !sum_eq(
      successor_base, successor_step, popped_due
  );

  // results with the placed cell in its entry, unpopped and after a pop
  item_set_t [OrderItems-1:0] kept_ahead;
  item_set_t popped_ahead;
  item_set_t popped_behind;
  item_set_t enabled_ahead;
  item_set_t enabled_behind;
  item_set_t successor_ahead;
  item_set_t successor_behind;

  always_comb begin
    for (int first = 0; first < OrderItems; first++) begin
      kept_ahead[first] = placed_in_entry(pair_ahead[first], hold_free_i);
    end
    for (int index = 0; index < HoldingEntries; index++) begin
      if (hold_free_i[index]) kept_ahead[ItemHold+index] = kept_ahead[ItemPlaced];
    end
    popped_ahead = placed_in_entry(popped_ahead_raw, hold_free_i);
    popped_behind = placed_in_entry(popped_behind_raw, hold_free_i);
    enabled_ahead = placed_in_entry(enabled_ahead_raw, hold_free_i);
    enabled_behind = placed_in_entry(enabled_behind_raw, hold_free_i);
    successor_ahead = placed_in_entry((successor_ahead_raw & ~popped) |
                                      (successor_before_popped ? popped : '0), hold_free_i);
    successor_behind = placed_in_entry((successor_behind_raw & ~popped) |
                                       (popped_before_successor ? popped : '0), hold_free_i);
  end

  // order bits of both outcomes
  item_set_t [OrderItems-1:0] committed_ahead;

  always_comb begin
    committed_ahead = kept_ahead;
    for (int first = 0; first < OrderItems; first++) begin
      for (int second = 0; second < OrderItems; second++) begin
        if (first != second && first != ItemSuccessor && second != ItemSuccessor) begin
          if (popped[first]) begin
            committed_ahead[first][second] = popped_ahead[second];
          end else if (popped[second]) begin
            committed_ahead[first][second] = popped_behind[first];
          end
        end
      end
    end
    for (int other = 0; other < OrderItems; other++) begin
      committed_ahead[ItemSuccessor][other] = successor_ahead[other];
      committed_ahead[other][ItemSuccessor] = successor_behind[other];
    end
  end

  item_set_t [OrderItems-1:0] kept_order;

  always_comb begin
    kept_order = kept_ahead;
    for (int other = 0; other < OrderItems; other++) begin
      kept_order[ItemSuccessor][other] = enabled_ahead[other];
      kept_order[other][ItemSuccessor] = enabled_behind[other];
    end
  end

  // eligibility of both outcomes
  item_set_t kept_now;
  item_set_t kept_next;
  item_set_t committed_now;
  item_set_t committed_next;
  logic popped_now;
  logic popped_next;

  assign popped_now  = cycle_le(popped_due, horizon_now);
  assign popped_next = cycle_le(popped_due, horizon_next);

  always_comb begin
    for (int item = 0; item < OrderItems; item++) begin
      kept_now[item]  = cycle_le(due[item], horizon_now);
      kept_next[item] = cycle_le(due[item], horizon_next);
    end
    kept_now  = placed_in_entry(kept_now, hold_free_i);
    kept_next = placed_in_entry(kept_next, hold_free_i);
    for (int item = 0; item < OrderItems; item++) begin
      committed_now[item]  = popped[item] ? popped_now : kept_now[item];
      committed_next[item] = popped[item] ? popped_next : kept_next[item];
    end
    kept_now[ItemSuccessor] = 1'b0;
    kept_now[ItemReplacement] = 1'b0;
    committed_now[ItemSuccessor] = 1'b0;
    committed_now[ItemReplacement] = 1'b0;
    kept_next[ItemSuccessor] = sum_lt(enable_base_i, cycle_t'(enable_offset_i), horizon_next) ||
        sum_eq(enable_base_i, cycle_t'(enable_offset_i), horizon_next);
    if (successor_paced_i) begin
      committed_next[ItemSuccessor] = cycle_le(paced_due_i, horizon_next);
    end else begin
      committed_next[ItemSuccessor] = sum_lt(successor_base, successor_step, horizon_next) ||
          sum_eq(successor_base, successor_step, horizon_next);
    end
  end

  // The commit picks last, order bits are data and every cycle overwrites them. The order bits
  // are registered twice, one copy for the select stage's mover search, to halve their fanout.
  always_ff @(posedge clk_i) begin
    before_o        <= commit_i ? committed_ahead : kept_order;
    before_move_o   <= commit_i ? committed_ahead : kept_order;
    eligible_now_o  <= commit_i ? committed_now : kept_now;
    eligible_next_o <= commit_i ? committed_next : kept_next;
  end

  // a paced successor is due four cycles after its commit at the earliest
  `JTG_ASSERT(PacedDueAhead, commit_i && successor_paced_i |-> !cycle_lt(paced_due_i, horizon_next))
  `JTG_ASSERT(OnePopped, commit_i |-> $onehot0(popped))

endmodule
