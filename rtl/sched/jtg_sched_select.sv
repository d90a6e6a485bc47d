`include "jtg_assert.svh"

module jtg_sched_select
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               clear_i,
    // order stage of the last cycle
    input  item_set_t [    OrderItems-1:0]                     before_i,
    input  item_set_t [    OrderItems-1:0]                     before_move_i,
    input  item_set_t                                          eligible_now_i,
    input  item_set_t                                          eligible_next_i,
    // queue heads
    input  logic      [   NumChannels-1:0]                     wheel_valid_i,
    input  logic      [   NumChannels-1:0][      FlowBits-1:0] wheel_flow_i,
    input  cycle_t    [   NumChannels-1:0]                     wheel_due_i,
    input  logic      [   NumChannels-1:0]                     late_valid_i,
    input  logic      [   NumChannels-1:0][      FlowBits-1:0] late_flow_i,
    input  cycle_t    [   NumChannels-1:0]                     late_due_i,
    // late heads of the next cycle that a move of this cycle brings
    input  logic      [   NumChannels-1:0]                     late_moved_i,
    // seconds of the queues, and the popped head's next cell against this cycle's cells
    input  logic      [   NumChannels-1:0]                     wheel_second_valid_i,
    input  logic      [   NumChannels-1:0][      FlowBits-1:0] wheel_second_flow_i,
    input  logic      [   NumChannels-1:0]                     late_second_valid_i,
    input  logic      [   NumChannels-1:0][      FlowBits-1:0] late_second_flow_i,
    input  item_set_t                                          popped_ahead_i,
    input  item_set_t                                          popped_behind_i,
    input  logic                                               popped_next_i,
    input  cycle_t                                             popped_due_i,
    // holding entries
    input  logic      [HoldingEntries-1:0]                     hold_valid_i,
    input  logic      [HoldingEntries-1:0][      FlowBits-1:0] hold_flow_i,
    input  channel_t  [HoldingEntries-1:0]                     hold_channel_i,
    input  logic      [HoldingEntries-1:0][   NumChannels-1:0] hold_channel_hot_i,
    input  cycle_t    [HoldingEntries-1:0]                     hold_due_i,
    input  logic      [HoldingEntries-1:0][HoldingEntries-1:0] hold_older_i,
    // cell placed now and the cell in F1, placed in the next cycle
    input  logic                                               placed_i,
    input  logic      [      FlowBits-1:0]                     placed_flow_i,
    input  channel_t                                           placed_channel_i,
    input  logic      [   NumChannels-1:0]                     placed_channel_hot_i,
    input  cycle_t                                             placed_due_i,
    input  logic                                               forming_i,
    input  logic                                               forming_drop_i,
    input  logic      [      FlowBits-1:0]                     forming_flow_i,
    input  channel_t                                           forming_channel_i,
    input  logic      [   NumChannels-1:0]                     forming_channel_hot_i,
    input  cycle_t                                             forming_due_i,
    // credit of the next cycle
    input  logic      [   NumChannels-1:0]                     credit_next_ok_i,
    // the commit of this cycle, a choice (late) or a drop, and a drop in the last cycle
    input  logic                                               choose_i,
    input  logic                                               choose_stale_i,
    input  logic                                               drop_i,
    input  logic                                               dropped_i,
    // purge candidate, valid after a choice of this cycle or without one
    input  logic                                               purge_after_i,
    input  logic                                               purge_without_i,
    input  logic      [      FlowBits-1:0]                     purge_flow_i,
    input  cycle_t                                             purge_due_i,
    input  logic      [      FlowBits-1:0]                     purge_prev_i,
    input  logic      [   NumChannels-1:0]                     purge_wheel_i,
    input  logic      [   NumChannels-1:0]                     purge_late_i,
    input  channel_t                                           purge_channel_i,
    output logic                                               purge_hold_o,
    // stale flags of the heads and entries, and the stale bits of the movers read now
    input  logic      [   NumChannels-1:0]                     wheel_stale_i,
    input  logic      [   NumChannels-1:0]                     late_stale_i,
    input  logic      [HoldingEntries-1:0]                     hold_stale_i,
    input  hold_set_t                                          item_stale_i,
    output logic      [   NumChannels-1:0]                     move_stale_o,
    output logic      [   NumChannels-1:0]                     offer_o,
    // movers of this cycle, by channel and by holding item
    output logic      [   NumChannels-1:0]                     move_o,
    output logic      [   NumChannels-1:0][      FlowBits-1:0] move_flow_o,
    output cycle_t    [   NumChannels-1:0]                     move_due_o,
    output hold_set_t                                          move_item_o,
    output logic      [     HoldItems-1:0][      FlowBits-1:0] item_flow_o,
    output channel_t  [     HoldItems-1:0]                     item_channel_o,
    // selection for the commit of the next cycle
    output logic                                               sel_valid_o,
    output channel_t                                           sel_channel_o,
    output logic      [      FlowBits-1:0]                     sel_flow_o,
    output logic      [    FieldReads-1:0][      FlowBits-1:0] sel_read_flow_o,
    output cycle_t                                             sel_due_o,
    output logic      [   NumChannels-1:0]                     sel_wheel_o,
    output logic      [   NumChannels-1:0]                     sel_late_o,
    output logic                                               sel_drop_o,
    output logic                                               sel_purge_o,
    output logic      [   PoppedPicks-1:0][   NumChannels-1:0] sel_wheel_pick_o,
    output logic      [   PoppedPicks-1:0][   NumChannels-1:0] sel_late_pick_o,
    output logic      [      FlowBits-1:0]                     sel_prev_o
);

  typedef logic [ViewItems-1:0] view_set_t;
  typedef logic [NumChannels-1:0] channel_set_t;

  // order item of a late head that arrived by a move in the last cycle
  logic [NumChannels-1:0] late_moved_q;
  item_set_t [NumChannels-1:0] late_item_q;

  // each cell of this cycle with its order item of the last cycle
  item_set_t [ViewItems-1:0] item_of;
  logic [ViewItems-1:0] present;
  channel_t [ViewItems-1:0] channel_of;
  channel_set_t [ViewItems-1:0] hot_of;
  logic [ViewItems-1:0][FlowBits-1:0] flow_of;
  cycle_t [ViewItems-1:0] due_of;
  view_set_t stale_of;

  // A drop that commits now and pops a head leaves the queue's second as its head in the next
  // cycle. The commit is known from registers, so the second takes the head's place in the view
  // early, with the order stage's compares of this cycle for its row and column.
  logic [NumChannels-1:0] drop_wheel;
  logic [NumChannels-1:0] drop_late;
  logic [NumChannels-1:0] late_present;
  view_set_t dropped_view;

  assign drop_wheel = drop_i ? sel_wheel_o : '0;
  assign drop_late  = drop_i ? sel_late_o : '0;

  always_comb begin
    dropped_view = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      dropped_view[ViewWheel+channel] = drop_wheel[channel];
      dropped_view[ViewLate+channel]  = drop_late[channel];
      late_present[channel] = drop_late[channel] ? late_second_valid_i[channel] :
          late_valid_i[channel];
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      item_of[ViewWheel+channel] = item_set_t'(1) << (ItemWheel + channel);
      item_of[ViewLate+channel] = late_moved_q[channel] ? late_item_q[channel] :
          item_set_t'(1) << (ItemLate + channel);
      present[ViewWheel+channel] = wheel_valid_i[channel];
      present[ViewLate+channel] = late_valid_i[channel];
      channel_of[ViewWheel+channel] = channel_t'(channel);
      channel_of[ViewLate+channel] = channel_t'(channel);
      hot_of[ViewWheel+channel] = channel_set_t'(1) << channel;
      hot_of[ViewLate+channel] = channel_set_t'(1) << channel;
      flow_of[ViewWheel+channel] = drop_wheel[channel] ? wheel_second_flow_i[channel] :
          wheel_flow_i[channel];
      flow_of[ViewLate+channel] = drop_late[channel] ? late_second_flow_i[channel] :
          late_flow_i[channel];
      due_of[ViewWheel+channel] = drop_wheel[channel] ? popped_due_i : wheel_due_i[channel];
      due_of[ViewLate+channel] = drop_late[channel] ? popped_due_i : late_due_i[channel];
      stale_of[ViewWheel+channel] = wheel_stale_i[channel];
      stale_of[ViewLate+channel] = late_stale_i[channel];
    end
    for (int index = 0; index < HoldingEntries; index++) begin
      item_of[ViewHold+index] = item_set_t'(1) << (ItemHold + index);
      present[ViewHold+index] = hold_valid_i[index];
      channel_of[ViewHold+index] = hold_channel_i[index];
      hot_of[ViewHold+index] = hold_channel_hot_i[index];
      flow_of[ViewHold+index] = hold_flow_i[index];
      due_of[ViewHold+index] = hold_due_i[index];
      stale_of[ViewHold+index] = hold_stale_i[index];
    end
    item_of[ViewPlaced] = item_set_t'(1) << (ItemForming);
    present[ViewPlaced] = placed_i;
    channel_of[ViewPlaced] = placed_channel_i;
    hot_of[ViewPlaced] = placed_channel_hot_i;
    flow_of[ViewPlaced] = placed_flow_i;
    due_of[ViewPlaced] = placed_due_i;
    stale_of[ViewPlaced] = 1'b0;
    item_of[ViewForming] = forming_drop_i ? item_set_t'(1) << (ItemReplacement) : item_set_t'(1) << (ItemSuccessor);
    present[ViewForming] = forming_i;
    channel_of[ViewForming] = forming_channel_i;
    hot_of[ViewForming] = forming_channel_hot_i;
    flow_of[ViewForming] = forming_flow_i;
    due_of[ViewForming] = forming_due_i;
    stale_of[ViewForming] = 1'b0;
  end

  // order bits and eligibility of this cycle's cells, picked from the registered ones, and the
  // order bits again from the mover search's own copy
  view_set_t [ViewItems-1:0] ahead;
  view_set_t [ViewItems-1:0] move_ahead;
  view_set_t eligible_now;
  view_set_t eligible_next;

  always_comb begin
    for (int first = 0; first < ViewItems; first++) begin
      item_set_t row;
      item_set_t move_row;
      row = '0;
      move_row = '0;
      for (int item = 0; item < OrderItems; item++) begin
        if (item_of[first][item]) row = row | before_i[item];
        if (item_of[first][item]) move_row = move_row | before_move_i[item];
      end
      for (int second = 0; second < ViewItems; second++) begin
        ahead[first][second] = |(row & item_of[second]);
        move_ahead[first][second] = |(move_row & item_of[second]);
      end
      eligible_now[first]  = present[first] && |(item_of[first] & eligible_now_i);
      eligible_next[first] = present[first] && |(item_of[first] & eligible_next_i);
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (drop_wheel[channel]) begin
        eligible_next[ViewWheel+channel] = wheel_second_valid_i[channel] && popped_next_i;
      end
    end
  end

  // The order stage's compares of this cycle take the dues of this cycle's cells, and each
  // view position equals its order item, so the dropped head's row and column are read from them
  // by position.
  view_set_t [ViewItems-1:0] ahead_view;

  always_comb begin
    for (int first = 0; first < ViewItems; first++) begin
      for (int second = 0; second < ViewItems; second++) begin
        if (dropped_view[first]) begin
          ahead_view[first][second] = popped_ahead_i[second];
        end else if (dropped_view[second]) begin
          ahead_view[first][second] = popped_behind_i[first];
        end else begin
          ahead_view[first][second] = ahead[first][second];
        end
      end
    end
  end

  // smaller due first, then the earlier placed: entries by age, then the cell placed now,
  // then the cell in F1
  function automatic logic precedes(int unsigned first, int unsigned second,
                                    view_set_t [ViewItems-1:0] order,
                                    logic [HoldingEntries-1:0][HoldingEntries-1:0] older);
    logic placed_first;
    if (order[first][second]) return 1'b1;
    if (order[second][first]) return 1'b0;
    if (first >= ViewHold + HoldingEntries || second >= ViewHold + HoldingEntries) begin
      return first < second;
    end
    placed_first = older[first-ViewHold][second-ViewHold];
    return placed_first;
  endfunction

  // Holding movers: eligible, no eligible earlier cell of the channel. The channels are compared
  // one-hot, as registered beside the binary ones, so no decode sits in front of this search.
  localparam int unsigned NextItems = HoldItems + 1;

  function automatic logic [NextItems-1:0] holding_movers(
      view_set_t eligible, view_set_t [ViewItems-1:0] order, channel_set_t [ViewItems-1:0] hot,
      logic [HoldingEntries-1:0][HoldingEntries-1:0] older);
    logic [NextItems-1:0] movers;
    for (int index = 0; index < NextItems; index++) begin
      movers[index] = eligible[ViewHold+index];
      for (int other = 0; other < NextItems; other++) begin
        if (other != index && eligible[ViewHold+other] &&
            |(hot[ViewHold+other] & hot[ViewHold+index]) &&
            !precedes(
                ViewHold + index, ViewHold + other, order, older
            )) begin
          movers[index] = 1'b0;
        end
      end
    end
    return movers;
  endfunction

  // The cell in F1 is placed only in the next cycle, so it is masked out of this cycle's
  // movers. The order stage already gives it no eligible-now bit. The placed flag arrives late
  // from the flush, so both searches run with and without the placed cell and the flag picks one.
  localparam view_set_t PlacedBit = view_set_t'(1) << ViewPlaced;
  localparam view_set_t FormingBit = view_set_t'(1) << ViewForming;

  view_set_t now_absent;
  view_set_t now_placed;
  view_set_t next_absent;
  view_set_t next_placed;
  hold_set_t mover;
  logic [NextItems-1:0] next_mover;

  // A drop of the cell that moves into its empty late queue now takes it from the late queue,
  // so the search for the mover of the next cycle leaves it out. The cell is found by flow, from
  // a copy of the selection's flow of its own, because the search waits for it. A flow has one
  // cell, so no other drop matches a held cell. The placed cell's flag comes late, and leaving
  // out a cell that is not placed changes nothing.
  logic [FlowBits-1:0] drop_flow_q;
  hold_set_t dropped_held;
  view_set_t held_out;

  always_comb begin
    held_out = '0;
    for (int index = 0; index < HoldItems; index++) begin
      dropped_held[index] = drop_i && flow_of[ViewHold+index] == drop_flow_q &&
          (index == HoldingEntries || present[ViewHold+index]);
      held_out[ViewHold+index] = dropped_held[index];
    end
  end

  assign now_absent  = eligible_now & ~FormingBit & ~PlacedBit;
  assign now_placed  = now_absent | (eligible_now_i[ItemForming] ? PlacedBit : '0);
  assign next_absent = eligible_next & ~PlacedBit & ~held_out;
  assign next_placed = (next_absent | (eligible_next_i[ItemForming] ? PlacedBit : '0)) &
      ~held_out;

  always_comb begin
    if (placed_i) begin
      mover      = hold_set_t'(holding_movers(now_placed, move_ahead, hot_of, hold_older_i));
      next_mover = holding_movers(next_placed, move_ahead, hot_of, hold_older_i);
    end else begin
      mover      = hold_set_t'(holding_movers(now_absent, move_ahead, hot_of, hold_older_i));
      next_mover = holding_movers(next_absent, move_ahead, hot_of, hold_older_i);
    end
  end

  assign move_item_o = mover;

  always_comb begin
    move_o       = '0;
    move_flow_o  = '0;
    move_due_o   = '0;
    move_stale_o = '0;
    for (int index = 0; index < HoldItems; index++) begin
      item_flow_o[index]    = flow_of[ViewHold+index];
      item_channel_o[index] = channel_of[ViewHold+index];
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (mover[index] && hot_of[ViewHold+index][channel]) begin
          move_o[channel]       = 1'b1;
          move_flow_o[channel]  = flow_of[ViewHold+index];
          move_due_o[channel]   = due_of[ViewHold+index];
          move_stale_o[channel] = item_stale_i[index];
        end
      end
    end
  end

  // channel offers of the next cycle: the late head is the queue's head, else this cycle's
  // mover, else the next cycle's mover
  view_set_t [NumChannels-1:0] late_pick;
  view_set_t [NumChannels-1:0] late_first;
  view_set_t [NumChannels-1:0] pick;
  logic [NumChannels-1:0] late_ok;
  logic [NumChannels-1:0] wheel_ok;
  logic [NumChannels-1:0] take_late;
  logic [NumChannels-1:0] offer_ok;
  logic [NumChannels-1:0] late_stale;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      view_set_t moving;
      view_set_t kept_moving;
      view_set_t next_moving;
      moving = '0;
      next_moving = '0;
      for (int index = 0; index < NextItems; index++) begin
        if (hot_of[ViewHold+index][channel]) begin
          if (index < HoldItems) moving[ViewHold+index] = mover[index];
          next_moving[ViewHold+index] = next_mover[index];
        end
      end
      kept_moving = moving & ~held_out;
      if (late_present[channel]) begin
        late_pick[channel] = view_set_t'(1) << (ViewLate + channel);
      end else if (kept_moving != '0) begin
        late_pick[channel] = kept_moving;
      end else begin
        late_pick[channel] = next_moving;
      end
      late_ok[channel]  = late_pick[channel] != '0;
      wheel_ok[channel] = eligible_next[ViewWheel+channel];
      for (int item = 0; item < ViewItems; item++) begin
        late_first[channel][item] = ahead_view[item][ViewWheel+channel];
      end
      late_first[channel] = late_first[channel] & late_pick[channel];
      late_stale[channel] = (late_pick[channel] & stale_of) != '0;
      take_late[channel] = late_ok[channel] && (!wheel_ok[channel] || late_first[channel] != '0);
      offer_ok[channel] = wheel_ok[channel] || late_ok[channel];
      pick[channel] = take_late[channel] ? late_pick[channel] : view_set_t'(1) << (ViewWheel + channel);
      offer_o[channel] = eligible_now[ViewWheel+channel] || late_valid_i[channel] || moving != '0;
    end
  end

  // Order of two channels' offers. It is formed for each pairing of wheel and late heads beside
  // the choice between them, which then picks one, so that choice is not chained in front of
  // the order lookup. A late head is the channel's late-queue head or a holding item.
  localparam int unsigned LateItems = NextItems + 1;

  typedef logic [$clog2(ViewItems)-1:0] view_index_t;

  function automatic view_index_t late_view(int unsigned channel, int unsigned index);
    return view_index_t'((index == 0) ? ViewLate + channel : ViewHold + index - 1);
  endfunction

  logic [NumChannels-1:0][  LateItems-1:0] late_set;
  logic [  ViewItems-1:0][NumChannels-1:0] ahead_of_late;
  logic [NumChannels-1:0][NumChannels-1:0] wheel_wheel;
  logic [NumChannels-1:0][NumChannels-1:0] wheel_late;
  logic [NumChannels-1:0][NumChannels-1:0] late_wheel;
  logic [NumChannels-1:0][NumChannels-1:0] late_late;
  logic [NumChannels-1:0][NumChannels-1:0] offer_ahead;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      for (int index = 0; index < LateItems; index++) begin
        late_set[channel][index] = late_pick[channel][late_view(channel, index)];
      end
    end
    for (int item = 0; item < ViewItems; item++) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        ahead_of_late[item][channel] = 1'b0;
        for (int index = 0; index < LateItems; index++) begin
          if (late_set[channel][index] && ahead_view[item][late_view(channel, index)]) begin
            ahead_of_late[item][channel] = 1'b1;
          end
        end
      end
    end
    for (int first = 0; first < NumChannels; first++) begin
      for (int second = 0; second < NumChannels; second++) begin
        wheel_wheel[first][second] = ahead_view[ViewWheel+first][ViewWheel+second];
        wheel_late[first][second]  = ahead_of_late[ViewWheel+first][second];
        late_wheel[first][second]  = 1'b0;
        late_late[first][second]   = 1'b0;
        for (int index = 0; index < LateItems; index++) begin
          if (late_set[first][index]) begin
            late_wheel[first][second] = late_wheel[first][second] ||
                ahead_view[late_view(first, index)][ViewWheel+second];
            late_late[first][second] = late_late[first][second] ||
                ahead_of_late[late_view(first, index)][second];
          end
        end
        if (take_late[first]) begin
          offer_ahead[first][second] = take_late[second] ? late_late[first][second] :
              late_wheel[first][second];
        end else begin
          offer_ahead[first][second] = take_late[second] ? wheel_late[first][second] :
              wheel_wheel[first][second];
        end
      end
    end
  end

  // Smallest due among channels with credit, the lower channel on a tie. Only when none of them
  // offers, the flagged stale offers of channels without credit compete for a drop. The head
  // choice picks each channel's drop bit beside its pick of the offer order, so the winner search
  // waits no longer than before.
  logic [NumChannels-1:0] credited;
  logic [NumChannels-1:0] droppable;
  logic [NumChannels-1:0] candidate;
  logic [NumChannels-1:0] winner;

  // no drop follows a drop within two cycles
  logic drop_block;

  assign drop_block = drop_i || dropped_i;
  assign credited = offer_ok & credit_next_ok_i;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      droppable[channel] = take_late[channel] ? late_ok[channel] && late_stale[channel] :
          wheel_ok[channel] && wheel_stale_i[channel];
    end
    droppable = drop_block ? '0 : droppable;
    candidate = (credited != '0) ? credited : droppable;
    for (int channel = 0; channel < NumChannels; channel++) begin
      winner[channel] = candidate[channel];
      for (int other = 0; other < NumChannels; other++) begin
        if (other < channel && candidate[other] && !offer_ahead[channel][other]) begin
          winner[channel] = 1'b0;
        end
        if (other > channel && candidate[other] && offer_ahead[other][channel]) begin
          winner[channel] = 1'b0;
        end
      end
    end
  end

  // The next cycle cannot choose after a choice now, so its record is the purge candidate
  // then. A choice is known late, so the winner is masked by it in the read-out, and the
  // candidate is read out beside the channels' picks.
  logic purge_after;
  logic purge_without;
  logic use_purge;
  logic [NumChannels-1:0] taken;

  assign purge_after   = purge_after_i && !choose_stale_i && !dropped_i;
  assign purge_without = purge_without_i && !drop_block && candidate == '0;
  assign use_purge     = choose_i ? purge_after : purge_without;
  assign taken         = choose_i ? '0 : winner;
  assign purge_hold_o  = (choose_i ? purge_after_i : purge_without_i) && !use_purge;

  // selection record, each channel's pick read out beside the winner's search
  logic [NumChannels-1:0][FlowBits-1:0] pick_flow;
  cycle_t [NumChannels-1:0] pick_due;
  channel_t chosen_channel;
  logic [FlowBits-1:0] chosen_flow;
  cycle_t chosen_due;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      pick_flow[channel] = '0;
      pick_due[channel]  = '0;
      for (int item = 0; item < ViewItems; item++) begin
        if (pick[channel][item]) begin
          pick_flow[channel] = flow_of[item];
          pick_due[channel]  = due_of[item];
        end
      end
    end
    chosen_channel = use_purge ? purge_channel_i : '0;
    chosen_flow = use_purge ? purge_flow_i : '0;
    chosen_due = use_purge ? purge_due_i : '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (taken[channel]) begin
        chosen_channel = channel_t'(channel);
        chosen_flow = pick_flow[channel];
        chosen_due = pick_due[channel];
      end
    end
  end

  // queue bits of the selection, registered again for the pick of the popped head's next due,
  // which the select stage waits for in the cycle of a drop
  logic [NumChannels-1:0] sel_wheel_d;
  logic [NumChannels-1:0] sel_late_d;

  assign sel_wheel_d = (taken & ~take_late) | (use_purge ? purge_wheel_i : '0);
  assign sel_late_d  = (taken & take_late) | (use_purge ? purge_late_i : '0);

  // late heads that a move brings, with the order item the mover has now
  item_set_t [NumChannels-1:0] moved_item;

  always_comb begin
    moved_item = '0;
    for (int index = 0; index < HoldItems; index++) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (mover[index] && hot_of[ViewHold+index][channel]) begin
          moved_item[channel] = (index < HoldingEntries) ?
              item_set_t'(1) << (ItemHold + index) : item_set_t'(1) << (ItemPlaced);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_o  <= 1'b0;
      late_moved_q <= '0;
    end else if (clear_i) begin
      sel_valid_o  <= 1'b0;
      late_moved_q <= '0;
    end else begin
      sel_valid_o  <= |taken || use_purge;
      late_moved_q <= late_moved_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sel_channel_o <= chosen_channel;
    sel_flow_o    <= chosen_flow;
    sel_read_flow_o <= {FieldReads{chosen_flow}};
    drop_flow_q   <= chosen_flow;
    sel_due_o     <= chosen_due;
    sel_wheel_o   <= sel_wheel_d;
    sel_late_o    <= sel_late_d;
    sel_wheel_pick_o <= {PoppedPicks{sel_wheel_d}};
    sel_late_pick_o  <= {PoppedPicks{sel_late_d}};
    sel_drop_o    <= use_purge || credited == '0;
    sel_purge_o   <= use_purge;
    sel_prev_o    <= purge_prev_i;
    late_item_q   <= moved_item;
  end

  `JTG_ASSERT_STATIC(ViewsAreItems, ViewWheel == ItemWheel && ViewLate == ItemLate &&
                    ViewHold == ItemHold && ViewPlaced == ItemPlaced && ViewForming == ItemForming)
  `JTG_ASSERT(MoveOrderCopy, before_move_i == before_i)
  `JTG_ASSERT(PoppedPickCopies, sel_wheel_pick_o == {PoppedPicks{sel_wheel_o}} &&
              sel_late_pick_o == {PoppedPicks{sel_late_o}})
  `JTG_ASSERT(DroppedMoverMoves,
              drop_i && (sel_late_o & ~late_valid_i) != '0 |-> $onehot(dropped_held & mover))
  `JTG_ASSERT(DroppedHeadNotHeld,
              drop_i && (sel_late_o & late_valid_i) != '0 |-> (held_out & present) == '0)
  `JTG_ASSERT(ReadFlowCopies, sel_read_flow_o == {FieldReads{sel_flow_o}} && drop_flow_q == sel_flow_o)
  `JTG_ASSERT(WinnerOneHot, $onehot0(winner))
  `JTG_ASSERT(WinnerHasCreditOrStale,
              (winner & ~credit_next_ok_i & ~((take_late & late_stale) | (~take_late & wheel_stale_i)))
              == '0)
  `JTG_ASSERT(CreditedFirst, credited != '0 |-> candidate == credited)
  `JTG_ASSERT(PurgeAlone, use_purge |-> taken == '0)
  `JTG_ASSERT(PurgeAtHeadOnce, $onehot0({purge_wheel_i, purge_late_i}))

endmodule
