`include "jtg_assert.svh"

module jtg_sched_choice
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    input  cycle_t                                      run_cycle_i,
    // a choice may be taken this cycle
    input  logic                                        enable_i,
    input  logic                                        ready_i,
    input  logic       [ NumChannels-1:0]               credit_ok_i,
    // queue heads
    input  logic       [ NumChannels-1:0]               wheel_valid_i,
    input  logic       [ NumChannels-1:0][FlowBits-1:0] wheel_flow_i,
    input  cycle_t     [ NumChannels-1:0]               wheel_due_i,
    input  logic       [ NumChannels-1:0]               late_valid_i,
    input  logic       [ NumChannels-1:0][FlowBits-1:0] late_flow_i,
    input  cycle_t     [ NumChannels-1:0]               late_due_i,
    input  logic       [ NumChannels-1:0]               late_busy_i,
    // cell placed into the holding set this cycle
    input  logic                                        hold_i,
    input  logic       [    FlowBits-1:0]               hold_flow_i,
    input  channel_t                                    hold_channel_i,
    input  cycle_t                                      hold_due_i,
    // chosen cell, a transfer when ready
    output logic                                        offer_valid_o,
    output logic                                        choose_o,
    output channel_t                                    choice_channel_o,
    output logic       [    FlowBits-1:0]               choice_flow_o,
    output cycle_t                                      choice_due_o,
    output logic       [ NumChannels-1:0]               offer_o,
    // queue updates
    output logic       [ NumChannels-1:0]               pop_wheel_o,
    output logic       [ NumChannels-1:0]               pop_late_o,
    output logic       [ NumChannels-1:0]               move_o,
    output logic       [ NumChannels-1:0][FlowBits-1:0] move_flow_o,
    output cycle_t     [ NumChannels-1:0]               move_due_o,
    // movers by item, for the late links
    output logic       [HoldingEntries:0]               move_item_o,
    output logic       [HoldingEntries:0][FlowBits-1:0] item_flow_o,
    output channel_t   [HoldingEntries:0]               item_channel_o
);

  localparam int unsigned Items = HoldingEntries + 1;
  localparam int unsigned NewItem = HoldingEntries;

  typedef struct packed {
    logic                      valid;
    logic [FlowBits-1:0] flow;
    channel_t                  channel;
    cycle_t                    due;
  } hold_entry_t;

  hold_entry_t [HoldingEntries-1:0] entry_q;
  logic [HoldingEntries-1:0] entry_valid_q;
  logic [HoldingEntries-1:0][HoldingEntries-1:0] older_q;
  hold_entry_t [Items-1:0] item;
  cycle_t horizon;

  assign horizon = run_cycle_i + cycle_t'(ChoiceLead);

  always_comb begin
    for (int index = 0; index < HoldingEntries; index++) begin
      item[index] = entry_q[index];
      item[index].valid = entry_valid_q[index];
    end
    item[NewItem] = '{
        valid: hold_i,
        flow : hold_flow_i,
        channel: hold_channel_i,
        due: hold_due_i
    };
  end

  // holding set: one mover per channel, smallest due then earliest placed
  logic [Items-1:0] eligible;
  logic [Items-1:0][Items-1:0] precedes;
  logic [Items-1:0] mover;

  always_comb begin
    for (int index = 0; index < Items; index++) begin
      eligible[index] = item[index].valid && cycle_le(item[index].due, horizon);
    end
    for (int index = 0; index < Items; index++) begin
      for (int other = 0; other < Items; other++) begin
        if (index == other) begin
          precedes[index][other] = 1'b0;
        end else if (item[index].due != item[other].due) begin
          precedes[index][other] = cycle_lt(item[index].due, item[other].due);
        end else if (index == NewItem) begin
          precedes[index][other] = 1'b0;
        end else if (other == NewItem) begin
          precedes[index][other] = 1'b1;
        end else begin
          precedes[index][other] = older_q[index][other];
        end
      end
    end
    for (int index = 0; index < Items; index++) begin
      mover[index] = eligible[index];
      for (int other = 0; other < Items; other++) begin
        if (other != index && eligible[other] && item[other].channel == item[index].channel &&
            !precedes[index][other]) begin
          mover[index] = 1'b0;
        end
      end
    end
  end

  assign move_item_o = mover;

  always_comb begin
    for (int index = 0; index < Items; index++) begin
      item_flow_o[index]    = item[index].flow;
      item_channel_o[index] = item[index].channel;
    end
  end

  always_comb begin
    move_o      = '0;
    move_flow_o = '0;
    move_due_o  = '0;
    for (int index = 0; index < Items; index++) begin
      if (mover[index]) begin
        move_o[item[index].channel]      = 1'b1;
        move_flow_o[item[index].channel] = item[index].flow;
        move_due_o[item[index].channel]  = item[index].due;
      end
    end
  end

  // every due of the cycle compared once, in parallel
  // The offers and the winner are then picked from these bits, so the choice
  // has one compare level instead of the three of mover, late head and channel.
  localparam int unsigned WheelItem = 0;
  localparam int unsigned LateItem = NumChannels;
  localparam int unsigned HoldItem = 2 * NumChannels;
  localparam int unsigned AllItems = 2 * NumChannels + Items;

  cycle_t [AllItems-1:0] due_of;
  logic [AllItems-1:0][AllItems-1:0] earlier;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      due_of[WheelItem+channel] = wheel_due_i[channel];
      due_of[LateItem+channel]  = late_due_i[channel];
    end
    for (int index = 0; index < Items; index++) begin
      due_of[HoldItem+index] = item[index].due;
    end
  end

  always_comb begin
    earlier = '0;
    for (int first = 0; first < AllItems; first++) begin
      for (int second = first + 1; second < AllItems; second++) begin
        earlier[first][second] = cycle_lt(due_of[first], due_of[second]);
        earlier[second][first] = cycle_lt(due_of[second], due_of[first]);
      end
    end
  end

  // channel offers: the wheel head when due by the horizon, else the late head
  logic [NumChannels-1:0] wheel_ok;
  logic [NumChannels-1:0] late_ok;
  logic [NumChannels-1:0] late_first;
  logic [NumChannels-1:0] take_late;
  logic [NumChannels-1:0][Items-1:0] mover_of;
  logic [NumChannels-1:0][AllItems-1:0] pick;
  logic [NumChannels-1:0][FlowBits-1:0] late_flow;
  cycle_t [NumChannels-1:0] late_due;
  logic [NumChannels-1:0] offer_ok;
  logic [NumChannels-1:0][FlowBits-1:0] offer_flow;
  cycle_t [NumChannels-1:0] offer_due;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      for (int index = 0; index < Items; index++) begin
        mover_of[channel][index] = mover[index] && item[index].channel == channel_t'(channel);
      end
      wheel_ok[channel] = wheel_valid_i[channel] && cycle_le(wheel_due_i[channel], horizon);
      if (late_busy_i[channel]) begin
        late_ok[channel]    = late_valid_i[channel];
        late_first[channel] = earlier[LateItem+channel][WheelItem+channel];
        late_flow[channel]  = late_flow_i[channel];
        late_due[channel]   = late_due_i[channel];
      end else begin
        late_ok[channel]    = move_o[channel];
        late_first[channel] = 1'b0;
        for (int index = 0; index < Items; index++) begin
          if (mover_of[channel][index] && earlier[HoldItem+index][WheelItem+channel]) begin
            late_first[channel] = 1'b1;
          end
        end
        late_flow[channel] = move_flow_o[channel];
        late_due[channel]  = move_due_o[channel];
      end
      take_late[channel] = late_ok[channel] && (!wheel_ok[channel] || late_first[channel]);
      offer_ok[channel] = wheel_ok[channel] || late_ok[channel];
      offer_flow[channel] = take_late[channel] ? late_flow[channel] : wheel_flow_i[channel];
      offer_due[channel] = take_late[channel] ? late_due[channel] : wheel_due_i[channel];
      offer_o[channel] = offer_ok[channel] || late_busy_i[channel];

      // the item behind the offer, one-hot
      pick[channel] = '0;
      pick[channel][WheelItem+channel] = !take_late[channel];
      pick[channel][LateItem+channel] = take_late[channel] && late_busy_i[channel];
      for (int index = 0; index < Items; index++) begin
        pick[channel][HoldItem+index] = take_late[channel] && !late_busy_i[channel] &&
            mover_of[channel][index];
      end
    end
  end

  // offer of one channel before that of another, from the picked items
  function automatic logic offer_before(logic [AllItems-1:0] first_pick,
                                        logic [AllItems-1:0] second_pick,
                                        logic [AllItems-1:0][AllItems-1:0] order);
    logic ahead;
    ahead = 1'b0;
    for (int first = 0; first < AllItems; first++) begin
      for (int second = 0; second < AllItems; second++) begin
        if (first_pick[first] && second_pick[second] && order[first][second]) ahead = 1'b1;
      end
    end
    return ahead;
  endfunction

  // smallest due among channels with credit, the lower channel on a tie
  logic [NumChannels-1:0] candidate;
  logic [NumChannels-1:0] winner;

  always_comb begin
    candidate = offer_ok & credit_ok_i;
    for (int channel = 0; channel < NumChannels; channel++) begin
      winner[channel] = candidate[channel];
      for (int other = 0; other < NumChannels; other++) begin
        if (other < channel && candidate[other] && !offer_before(
                pick[channel], pick[other], earlier
            )) begin
          winner[channel] = 1'b0;
        end
        if (other > channel && candidate[other] && offer_before(
                pick[other], pick[channel], earlier
            )) begin
          winner[channel] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    choice_channel_o = '0;
    choice_flow_o    = '0;
    choice_due_o     = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (winner[channel]) begin
        choice_channel_o = channel_t'(channel);
        choice_flow_o    = offer_flow[channel];
        choice_due_o     = offer_due[channel];
      end
    end
  end

  assign offer_valid_o = enable_i && (|winner);
  assign choose_o      = offer_valid_o && ready_i;
  assign pop_wheel_o   = choose_o ? (winner & ~take_late) : '0;
  assign pop_late_o    = choose_o ? (winner & take_late) : '0;

  // holding set update: movers leave, a new cell that stays takes a free entry
  logic [HoldingEntries-1:0] free;
  logic [HoldingEntries-1:0] insert;
  logic new_stays;

  assign new_stays = hold_i && !mover[NewItem];

  always_comb begin
    for (int index = 0; index < HoldingEntries; index++) begin
      free[index] = !entry_valid_q[index] || mover[index];
    end
    insert = '0;
    for (int index = HoldingEntries - 1; index >= 0; index--) begin
      if (free[index]) begin
        insert = '0;
        insert[index] = new_stays;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (clear_i) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~mover[HoldingEntries-1:0]) | insert;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < HoldingEntries; index++) begin
      if (insert[index]) begin
        entry_q[index] <= item[NewItem];
        for (int other = 0; other < HoldingEntries; other++) begin
          older_q[index][other] <= 1'b0;
          older_q[other][index] <= (other != index);
        end
      end
    end
  end

  // the set never overflows, and a channel without a head never wins
  `JTG_ASSERT(HoldingRoom, new_stays |-> |free)
  `JTG_ASSERT(WinnerOneHot, $onehot0(winner))
  `JTG_ASSERT(WinnerHasCredit, choose_o |-> |(winner & credit_ok_i))

  // no cell is chosen ahead of its due by more than the choice lead, at any lag
  `JTG_ASSERT(ChosenDueReached, choose_o |-> !cycle_lt(horizon, choice_due_o))

endmodule
