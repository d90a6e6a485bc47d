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
    input  logic      [   NumChannels-1:0][PoppedPicks-1:0] wheel_two_pick_i,
    input  cycle_t                         merge_due_i,
    input  cycle_t    [   NumChannels-1:0] late_due_i,
    input  cycle_t    [   NumChannels-1:0] late_second_due_i,
    // refills pending in this cycle, and the due of the second they load
    input  logic      [   NumChannels-1:0] wheel_refill_i,
    input  logic      [   NumChannels-1:0] late_refill_i,
    input  cycle_t                         refill_due_i,
    // queue that the selection names, popped by a commit of this cycle
    input  logic      [   NumChannels-1:0] sel_wheel_i,
    input  logic      [   NumChannels-1:0] sel_late_i,
    input  logic      [   PoppedPicks-1:0][NumChannels-1:0] sel_wheel_pick_i,
    input  logic      [   PoppedPicks-1:0][NumChannels-1:0] sel_late_pick_i,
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
    output item_set_t                      eligible_next_o,
    // the popped head's next due against the items of this cycle, from registers
    output item_set_t                      popped_ahead_o,
    output item_set_t                      popped_behind_o,
    output logic                           popped_next_o,
    output cycle_t                         popped_due_o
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
  logic popped_refill;

  always_comb begin
    due = '0;
    popped = '0;
    popped_due = '0;
    popped_refill = 1'b0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      due[ItemWheel+channel] = wheel_valid_i[channel] ? wheel_due_i[channel] : merge_due_i;
      due[ItemLate+channel] = late_due_i[channel];
      popped[ItemWheel+channel] = sel_wheel_i[channel];
      popped[ItemLate+channel] = sel_late_i[channel];
      if (sel_wheel_i[channel]) popped_refill = wheel_refill_i[channel];
      if (sel_late_i[channel]) popped_refill = late_refill_i[channel];
    end
    for (int index = 0; index < HoldingEntries; index++) begin
      due[ItemHold+index] = hold_due_i[index];
    end
    // The select stage waits for this pick in the cycle of a drop, so each copy of the
    // selection's queue bits picks a part of the due, as an and-or of one-hot bits.
    for (int bit_index = 0; bit_index < CycleBits; bit_index++) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        popped_due[bit_index] = popped_due[bit_index] |
            (sel_wheel_pick_i[bit_index*PoppedPicks/CycleBits][channel] &&
             (wheel_two_pick_i[channel][bit_index*PoppedPicks/CycleBits] ?
              wheel_second_due_i[channel][bit_index] :
              merge_due_i[bit_index])) |
            (sel_late_pick_i[bit_index*PoppedPicks/CycleBits][channel] &&
             late_second_due_i[channel][bit_index]);
      end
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

  // The enabled cell is a sum in this cycle, so it is compared as one. The successor's delta
  // comes from the array read late in the cycle, and c + delta - x for each due x that the
  // successor meets is split at the delta's width. From registers alone come the borrow of
  // x - c out of the low bits, whether its upper bits are zero and its sign (x against c).
  // After the read, one sum of the delta and the low bits of c is compared with the low bits
  // of every x. The results equal those of a sum compare modulo 2^48. A paced successor can be
  // eligible only at due now + 4, so it is compared as that value.
  localparam int unsigned TargetPopped = OrderItems;
  localparam int unsigned TargetHorizon = OrderItems + 1;
  localparam int unsigned TargetRefill = OrderItems + 2;
  localparam int unsigned Targets = OrderItems + 3;
  localparam int unsigned UpperBits = CycleBits - 1 - DeltaBits;

  localparam item_set_t SuccessorCompared = ~((item_set_t'(1) << ItemSuccessor) |
                                               (item_set_t'(1) << ItemReplacement));

  // a >= b, from the carry out of a - b
  function automatic logic low_covers(delta_t a, delta_t b);
    logic [DeltaBits:0] carry_generate;
    logic [DeltaBits:0] carry_propagate;
    carry_generate  = {a & ~b, 1'b1};
    carry_propagate = {a ^ ~b, 1'b0};
    for (int level = 0; level < $clog2(DeltaBits + 1); level++) begin
      carry_generate  = carry_generate | (carry_propagate & (carry_generate << (1 << level)));
      carry_propagate = carry_propagate & (carry_propagate << (1 << level));
    end
    return carry_generate[DeltaBits];
  endfunction

  logic [UpperBits-1:0] commit_upper_inverse;
  delta_t successor_low;
  logic successor_carry;
  logic [Targets-1:0] successor_ahead_of;
  logic [Targets-1:0] successor_tie_of;
  logic successor_reached;

  assign commit_upper_inverse = ~commit_due_i[CycleBits-2:DeltaBits];

  jtg_prefix_adder #(
      .WIDTH(DeltaBits)
  ) u_successor_low (
      .a_i    (commit_due_i[DeltaBits-1:0]),
      .b_i    (successor_delta_i),
      .carry_i(1'b0),
      .sum_o  (successor_low),
      .carry_o(successor_carry)
  );

  for (genvar target = 0; target < Targets; target++) begin : g_target
    if (target == ItemSuccessor || target == ItemReplacement) begin : g_none
      assign successor_ahead_of[target] = 1'b0;
      assign successor_tie_of[target]   = 1'b0;
    end else begin : g_compare
      cycle_t target_due;
      logic no_borrow;
      logic [UpperBits-1:0] upper_half_sum;
      logic [UpperBits-2:0] upper_carry;
      logic upper_match;
      logic upper_zero;
      logic negative;
      logic low_reached;
      logic reaches;
      logic step_ahead;
      logic step_tie;

      if (target == TargetHorizon) begin : g_horizon_due
        assign target_due = horizon_next;
      end else if (target == TargetPopped) begin : g_popped_due
        assign target_due = popped_due;
      end else if (target == TargetRefill) begin : g_refill_due
        assign target_due = refill_due_i;
      end else begin : g_item_due
        assign target_due = due[target];
      end

      // x - c from registers
      assign no_borrow = low_covers(target_due[DeltaBits-1:0], commit_due_i[DeltaBits-1:0]);
      // Upper x + ~upper c + no_borrow is zero exactly when each bit's half sum equals the
      // carry that the bit below gives on the way to zero, so no carry chain is needed and the
      // borrow enters only at the lowest bit.
      assign upper_half_sum = target_due[CycleBits-2:DeltaBits] ^ commit_upper_inverse;
      assign upper_carry = target_due[CycleBits-3:DeltaBits] | commit_upper_inverse[UpperBits-2:0];
      assign upper_match = upper_half_sum[UpperBits-1:1] == upper_carry;
      assign upper_zero = upper_match && upper_half_sum[0] == no_borrow;
      assign negative = cycle_lt(target_due, commit_due_i);

      // delta >= x - c on the low bits, and the sign of c + delta - x
      assign low_reached = low_covers(successor_low, target_due[DeltaBits-1:0]);
      assign reaches = no_borrow ? successor_carry || low_reached :
          successor_carry && low_reached;
      assign step_ahead = !negative ^ (upper_zero && reaches);
      assign step_tie = upper_zero && !negative && successor_carry != no_borrow &&
          successor_low == target_due[DeltaBits-1:0];

      if (target == TargetHorizon) begin : g_horizon
        assign successor_reached = step_ahead || step_tie;
        assign successor_ahead_of[target] = 1'b0;
        assign successor_tie_of[target] = 1'b0;
      end else begin : g_due
        assign successor_ahead_of[target] = successor_paced_i ?
            cycle_lt(horizon_next, target_due) : step_ahead;
        assign successor_tie_of[target] = successor_paced_i ?
            horizon_next == target_due : step_tie;
      end
    end
  end

  // compares of register values
  item_set_t [OrderItems-1:0] pair_ahead;
  item_set_t popped_ahead_raw;
  item_set_t popped_behind_raw;
  item_set_t refill_ahead_raw;
  item_set_t refill_behind_raw;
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
    refill_ahead_raw = '0;
    refill_behind_raw = '0;
    enabled_ahead_raw = '0;
    enabled_behind_raw = '0;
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
        refill_ahead_raw[other]  = cycle_lt(refill_due_i, due[other]);
        refill_behind_raw[other] = !refill_ahead_raw[other] && refill_due_i != due[other];
      end
      if (other != ItemSuccessor && other != ItemReplacement) begin
        enabled_ahead_raw[other] = sum_lt(enable_base_i, cycle_t'(enable_offset_i), due[other]);
        enabled_behind_raw[other] = !enabled_ahead_raw[other] &&
            !sum_eq(enable_base_i, cycle_t'(enable_offset_i), due[other]);
      end
    end
  end

  assign successor_ahead_raw = successor_ahead_of[OrderItems-1:0];
  assign successor_behind_raw = ~successor_ahead_of[OrderItems-1:0] &
      ~successor_tie_of[OrderItems-1:0] & SuccessorCompared;
  // a pop that meets its queue's pending refill takes the landed second's compares
  assign successor_before_popped = popped_refill ? successor_ahead_of[TargetRefill] :
      successor_ahead_of[TargetPopped];
  assign popped_before_successor = popped_refill ?
      !successor_ahead_of[TargetRefill] && !successor_tie_of[TargetRefill] :
      !successor_ahead_of[TargetPopped] && !successor_tie_of[TargetPopped];

  assign popped_due_o    = popped_due;
  assign popped_ahead_o  = popped_ahead_raw;
  assign popped_behind_o = popped_behind_raw;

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
    popped_ahead = placed_in_entry(popped_refill ? refill_ahead_raw : popped_ahead_raw,
                                   hold_free_i);
    popped_behind = placed_in_entry(popped_refill ? refill_behind_raw : popped_behind_raw,
                                    hold_free_i);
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

  logic unrefilled_now;

  assign unrefilled_now = cycle_le(popped_due, horizon_now);
  assign popped_now  = popped_refill ? cycle_le(refill_due_i, horizon_now) : unrefilled_now;
  assign popped_next = popped_refill ? cycle_le(refill_due_i, horizon_next) :
      cycle_le(popped_due, horizon_next);
  assign popped_next_o = unrefilled_now;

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
      committed_next[ItemSuccessor] = successor_reached;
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
