`include "jtg_props.svh"

module jtg_sched_list_props
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input table_req_t                                    table_req_i,
    input table_rsp_t                                    table_rsp_o,
    input logic       [ BeatCountBits-1:0]               free_beats_i,
    input logic       [   NumChannels-1:0]               credit_ok_i,
    input logic       [   NumChannels-1:0]               credit_next_ok_i,
    input logic                                          quiesce_i,
    input logic                                          desc_ready_i,
    input run_state_e                                    state_q,
    input logic                                          start,
    input cycle_t                                        run_cycle_q,
    input logic                                          clear,
    input logic                                          scan,
    // formation
    input logic       [FLOWS_PER_PORT-1:0]               linked_q,
    input logic       [FLOWS_PER_PORT-1:0]               enable_q,
    input logic                                          f1_valid_q,
    input logic       [      FlowBits-1:0]               f1_flow_q,
    input logic                                          enable_pending_q,
    input logic       [      FlowBits-1:0]               enable_flow_q,
    input logic                                          place,
    input logic       [      FlowBits-1:0]               place_flow,
    input channel_t                                      place_channel,
    input cycle_t                                        place_due,
    input logic                                          place_hold,
    // wheel
    input logic                                          place_fine,
    input logic                                          place_coarse,
    input logic                                          place_append,
    input logic                                          migrate_start,
    input logic                                          migrate_active_q,
    input block_t                                        migrate_block_q,
    input block_t                                        open_block_q,
    input logic                                          migrate_fine_q,
    input logic       [      FlowBits-1:0]               migrate_flow_q,
    input channel_t                                      migrate_channel_q,
    input logic       [  FineSlotBits-1:0]               migrate_fine_slot_q,
    input logic       [   NumChannels-1:0]               merge_valid,
    input logic       [   NumChannels-1:0][FlowBits-1:0] merge_head,
    input cycle_t                                        merge_due,
    // queues, holding set and choice
    input logic       [   NumChannels-1:0]               wheel_valid,
    input logic       [   NumChannels-1:0][FlowBits-1:0] wheel_flow,
    input cycle_t     [   NumChannels-1:0]               wheel_due,
    input logic       [   NumChannels-1:0]               late_valid,
    input logic       [   NumChannels-1:0][FlowBits-1:0] late_flow,
    input cycle_t     [   NumChannels-1:0]               late_due,
    input logic       [HoldingEntries-1:0]               entry_valid_q,
    input logic       [  HoldingEntries:0][FlowBits-1:0] item_flow,
    input logic       [   NumChannels-1:0]               move,
    input logic       [   NumChannels-1:0][FlowBits-1:0] move_flow,
    input logic       [   NumChannels-1:0]               pop_wheel,
    input logic       [   NumChannels-1:0]               pop_late,
    input logic       [   NumChannels-1:0]               wheel_second_valid,
    input logic       [   NumChannels-1:0][FlowBits-1:0] wheel_second_flow,
    input logic       [   NumChannels-1:0]               late_second_valid,
    input logic       [   NumChannels-1:0][FlowBits-1:0] late_second_flow,
    input logic                                          chose_q,
    input logic                                          commit,
    input logic                                          choose,
    input logic                                          drop,
    input logic                                          stale,
    input logic                                          sel_purge,
    input logic       [      FlowBits-1:0]               choice_flow,
    input cycle_t                                        choice_due,
    // next pointers and link flags, with the requests of the last cycle
    input logic       [FLOWS_PER_PORT-1:0]               link_live,
    input logic       [      FlowBits-1:0]               link_next  [FLOWS_PER_PORT]
);

  localparam int unsigned CountBits = FlowBits + 2;
  // Dues stay within the coarse wheel's reach. At the shipped size the limits
  // below are wider than the table fields, so the rules hold for every write.
  localparam int unsigned Reach = CoarseSlots * RangeSlots;
  localparam int unsigned GapLimit = Reach / 4;

  typedef logic [CountBits-1:0] count_t;

  typedef enum logic [3:0] {
    AtNone    = 4'd0,
    AtFine    = 4'd1,
    AtCoarse  = 4'd2,
    AtMigrate = 4'd3,
    AtScan    = 4'd4,
    AtMerge   = 4'd5,
    AtWheel   = 4'd6,
    AtHold    = 4'd7,
    AtLate    = 4'd8
  } where_e;

  `JTG_FORMAL_RESET
  `JTG_FREE_CHOICE(pick)

  logic live;
  logic running;

  assign live    = state_q == RunPlace || state_q == RunLive;
  assign running = state_q == RunLive;

  // table requests, one at a time and after the answer to the last one
  logic outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (table_req_i.valid) begin
      outstanding_q <= 1'b1;
    end else if (table_rsp_o.done) begin
      outstanding_q <= 1'b0;
    end
  end

  `JTG_REQUIRE(ListTableOneAtATime, !(table_req_i.valid && outstanding_q))

  // integer cycles of a 40-bit gap field, and the range of a signed step
  function automatic logic gap_within(logic [GapBits-1:0] value);
    return (value >> FracBits) < GapBits'(GapLimit);
  endfunction

  function automatic logic step_within(logic [GapBits-1:0] value);
    logic [GapBits-1:0] size;
    size = value[GapBits-1] ? -value : value;
    return (size >> FracBits) < GapBits'(GapLimit);
  endfunction

  logic table_profile_write;
  logic table_flow_write;
  logic [TableDataBits-1:0] data;

  assign data = table_req_i.data;
  assign table_profile_write = table_req_i.valid && table_req_i.write &&
                               table_req_i.table_id == TableProfile;
  assign table_flow_write = table_req_i.valid && table_req_i.write &&
                            table_req_i.table_id == TableTxFlow;

  logic gaps_within;
  logic [GapBits-1:0] gap_a;
  logic [GapBits-1:0] gap_b;
  logic [GapBits-1:0] step;

  assign gap_a = {data[2*AxilDataBits+:8], data[AxilDataBits+:32]};
  assign gap_b = {data[4*AxilDataBits+:8], data[3*AxilDataBits+:32]};
  assign step = {data[6*AxilDataBits+:8], data[5*AxilDataBits+:32]};
  assign gaps_within = gap_within(gap_a) && gap_within(gap_b) && step_within(step);

  `JTG_REQUIRE(ListGapsInReach, !table_profile_write || gaps_within)
  `JTG_REQUIRE(ListOffsetInReach, !table_flow_write || (32'(data[2*AxilDataBits+:18]) < Reach))

  // Flow writes wait for the scan, to keep the tasks within their time limit.
  // With writes in every cycle they had reached only 23 cycles after 25 minutes.
  `JTG_NARROW(ListNoWriteBeforeScan, !(table_flow_write && (start || (live && !scan))))
  `JTG_REQUIRE(ListFreeBeatsInRange, free_beats_i <= BeatCountBits'(MaxBeats))

  // the early credit flag predicts the next cycle's flag when no cell is committed
  logic [NumChannels-1:0] credit_next_q;
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_next_q <= '0;
      running_q     <= 1'b0;
    end else begin
      credit_next_q <= credit_next_ok_i;
      running_q     <= state_q == RunLive;
    end
  end

  `JTG_REQUIRE(ListCreditPredicted,
               !(state_q == RunLive && running_q) || chose_q || credit_ok_i == credit_next_q)

  // the tracked flow changes only while no run holds a cell
  logic [FlowBits-1:0] tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= '0;
    end else if (state_q == RunIdle && pick) begin
      tracked_q <= tracked_q + 1'b1;
    end
  end

  // events of the tracked flow
  logic placed;
  logic placed_hold;
  logic purge;
  logic committed;
  logic purged;
  logic moved;
  channel_t moved_channel;
  logic from_wheel;
  logic from_late;
  logic from_mover;
  logic scanned;
  logic migrated;
  logic landed;
  logic forming;
  cycle_t scan_slot;
  where_e where_q;
  cycle_t due_q;
  channel_t channel_q;
  block_t block;

  assign scan_slot = run_cycle_q + cycle_t'(ScanLead);
  assign block = due_q[CycleBits-1:RangeSlotBits];
  assign placed = place && !clear && place_flow == tracked_q;
  assign placed_hold = placed && place_hold;
  // A purge is a drop that pops no queue: it takes the cell from behind a head.
  assign purge = drop && sel_purge && pop_wheel == '0 && pop_late == '0;
  assign committed = commit && choice_flow == tracked_q;
  assign purged = purge && choice_flow == tracked_q;
  assign scanned = scan && where_q == AtFine &&
                   scan_slot[FineSlotBits-1:0] == due_q[FineSlotBits-1:0];
  assign migrated = migrate_start && where_q == AtCoarse &&
                    migrate_block_q[CoarseSlotBits-1:0] == block[CoarseSlotBits-1:0];
  assign landed = migrate_fine_q && migrate_flow_q == tracked_q;
  assign forming = (f1_valid_q && f1_flow_q == tracked_q) || (place && place_flow == tracked_q) ||
                   (enable_pending_q && enable_flow_q == tracked_q);

  always_comb begin
    moved = 1'b0;
    moved_channel = '0;
    from_wheel = 1'b0;
    from_late = 1'b0;
    from_mover = 1'b0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (move[channel] && move_flow[channel] == tracked_q) begin
        moved = 1'b1;
        moved_channel = channel_t'(channel);
      end
      if (pop_wheel[channel] && wheel_valid[channel] && wheel_flow[channel] == tracked_q) begin
        from_wheel = 1'b1;
      end
      if (pop_late[channel] && late_valid[channel] && late_flow[channel] == tracked_q) begin
        from_late = 1'b1;
      end
      if (pop_late[channel] && !late_valid[channel] && move[channel] &&
          move_flow[channel] == tracked_q) begin
        from_mover = 1'b1;
      end
    end
  end

  // place of the tracked flow's cell
  where_e where_d;

  always_comb begin
    where_d = where_q;
    unique case (where_q)
      AtNone: begin
        if (placed_hold) begin
          where_d = committed ? AtNone : (moved ? AtLate : AtHold);
        end else if (placed && place_fine) begin
          where_d = AtFine;
        end else if (placed && place_coarse) begin
          where_d = AtCoarse;
        end else if (placed && place_append) begin
          where_d = AtMigrate;
        end
      end
      AtFine:    if (scanned) where_d = AtScan;
      AtCoarse:  if (migrated) where_d = AtMigrate;
      AtMigrate: if (landed) where_d = AtFine;
      AtScan:    where_d = AtMerge;
      AtMerge:   where_d = AtWheel;
      AtWheel:   if (committed) where_d = AtNone;
      AtHold: begin
        if (committed) where_d = AtNone;
        else if (moved) where_d = AtLate;
      end
      AtLate:    if (committed) where_d = AtNone;
      default:   where_d = where_q;
    endcase
    if (clear) begin
      where_d = AtNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      where_q   <= AtNone;
      due_q     <= '0;
      channel_q <= '0;
    end else begin
      where_q <= where_d;
      if (placed) begin
        due_q     <= place_due;
        channel_q <= place_channel;
      end
    end
  end

  // a cell is placed only for a linked flow without one, and taken only from where it is
  logic taken_right;
  logic purged_right;
  logic moved_right;

  assign taken_right = (where_q == AtWheel && from_wheel) || (where_q == AtLate && from_late) ||
                       ((where_q == AtHold || placed_hold) && from_mover);
  assign purged_right = purged &&
      ((where_q == AtWheel && !(wheel_valid[channel_q] && wheel_flow[channel_q] == tracked_q)) ||
       (where_q == AtLate && !(late_valid[channel_q] && late_flow[channel_q] == tracked_q)));
  assign moved_right = (where_q == AtHold && moved_channel == channel_q) ||
                       (where_q == AtNone && placed_hold && moved_channel == place_channel);

  `JTG_PROVE(ListPlacedOnce, !placed || where_q == AtNone)
  `JTG_PROVE(ListPlacedLinked, !placed || linked_q[tracked_q])
  `JTG_PROVE(ListTakenWhereHeld, !committed || taken_right || purged_right)
  `JTG_PROVE(ListPopIsCommit, (from_wheel || from_late || from_mover) == (committed && !purged))
  `JTG_PROVE(ListMovedFromHold, !moved || moved_right)

  // wheel: coarse slot of its own block, migration, fine slot and scan
  logic landed_right;

  assign landed_right = where_q == AtMigrate && migrate_channel_q == channel_q &&
                        migrate_fine_slot_q == due_q[FineSlotBits-1:0];

  `JTG_PROVE(ListCoarseUnopened, where_q != AtCoarse || block_lt(open_block_q, block))
  `JTG_PROVE(ListCoarseOwnBlock, !migrated || migrate_block_q == block)
  `JTG_PROVE(ListMigrating, where_q != AtMigrate || migrate_active_q)
  `JTG_PROVE(ListLandsOnce, !landed || landed_right)
  `JTG_PROVE(ListFineAhead, where_q != AtFine || !scan || cycle_le(scan_slot, due_q))
  `JTG_PROVE(ListScannedOnTime, !scanned || scan_slot == due_q)
  `JTG_PROVE(ListMerged, where_q != AtMerge || (merge_valid[channel_q] && merge_due == due_q))

  // queues and holding set
  logic [CountBits-1:0] entries;

  always_comb begin
    entries = '0;
    for (int index = 0; index < HoldingEntries; index++) begin
      entries = entries + count_t'(entry_valid_q[index] && item_flow[index] == tracked_q);
    end
  end

  `JTG_PROVE(ListHoldEntry, entries == count_t'(where_q == AtHold))
  `JTG_PROVE(ListWheelHolds, where_q != AtWheel || wheel_valid[channel_q])
  `JTG_PROVE(ListLateHolds, where_q != AtLate || late_valid[channel_q])

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    `JTG_PROVE(ListMergeHead,
               !(merge_valid[channel] && merge_head[channel] == tracked_q) ||
               (where_q == AtMerge && channel_q == channel_t'(channel)))
    `JTG_PROVE(ListWheelHead,
               !(wheel_valid[channel] && wheel_flow[channel] == tracked_q) ||
               (where_q == AtWheel && channel_q == channel_t'(channel) &&
                wheel_due[channel] == due_q))
    `JTG_PROVE(ListLateHead,
               !(late_valid[channel] && late_flow[channel] == tracked_q) ||
               (where_q == AtLate && channel_q == channel_t'(channel) &&
                late_due[channel] == due_q))
  end

  // A linked flow has its cell in one place or in formation, and a run
  // that has placed its flows links every enabled one.
  `JTG_PROVE(ListLinkedHeld, !live || (linked_q[tracked_q] == ((where_q != AtNone) || forming)))
  `JTG_PROVE(ListHeldOrForming, !live || !((where_q != AtNone) && forming))
  `JTG_PROVE(ListEnabledLinked, !running || !enable_q[tracked_q] || linked_q[tracked_q])
  `JTG_PROVE(ListIdleEmpty, state_q != RunIdle || (where_q == AtNone && !linked_q[tracked_q]))

  // cells placed and not yet taken, against the linked flows
  count_t cells_q;
  count_t linked;
  count_t formations;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q <= '0;
    end else if (clear) begin
      cells_q <= '0;
    end else begin
      cells_q <= cells_q + count_t'(place) - count_t'(commit);
    end
  end

  always_comb begin
    linked = '0;
    for (int flow = 0; flow < FLOWS_PER_PORT; flow ++) begin
      linked = linked + count_t'(linked_q[flow]);
    end
  end

  assign formations = count_t'(f1_valid_q) + count_t'(place) + count_t'(enable_pending_q);

  `JTG_PROVE(ListCount, !live || linked == cells_q + formations)

  // no drop selection within two cycles of a drop
  logic dropped_q;
  logic dropped_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q        <= 1'b0;
      dropped_before_q <= 1'b0;
    end else begin
      dropped_q        <= drop || (choose && stale);
      dropped_before_q <= dropped_q;
    end
  end

  `JTG_PROVE(ListDropsApart, !drop || !(dropped_q || dropped_before_q))

  // progress: a cycle that may choose and has a due offer with credit chooses,
  // and never a cell due after a due head of the tracked flow
  cycle_t horizon;
  logic may_choose;
  logic [NumChannels-1:0] offered;
  logic tracked_due;
  logic tracked_head;
  logic not_later;

  assign horizon = run_cycle_q + cycle_t'(ChoiceLead);
  assign may_choose = live && !quiesce_i && !chose_q && desc_ready_i;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      offered[channel] = (wheel_valid[channel] && cycle_le(wheel_due[channel], horizon)) ||
          late_valid[channel] || move[channel];
    end
  end

  assign tracked_due = cycle_le(due_q, horizon);
  assign tracked_head = credit_ok_i[channel_q] &&
      ((where_q == AtWheel && wheel_flow[channel_q] == tracked_q && tracked_due) ||
       (where_q == AtLate && late_flow[channel_q] == tracked_q));
  assign not_later = choose && cycle_le(choice_due, due_q);

  `JTG_PROVE(ListChoiceNotIdle, !(may_choose && |(offered & credit_ok_i)) || choose)
  `JTG_PROVE(ListHeadNotPassed, !(may_choose && tracked_head) || not_later)

  // A live link names the next cell of its entry's list, so it names a listed
  // cell behind another, from a listed cell, and at most one names a cell.
  logic in_list;
  logic at_head;
  logic [FLOWS_PER_PORT-1:0] names_tracked;

  assign in_list = where_q inside {AtFine, AtCoarse, AtMigrate, AtScan, AtMerge, AtWheel, AtLate};
  assign at_head = (wheel_valid[channel_q] && wheel_flow[channel_q] == tracked_q) ||
                   (late_valid[channel_q] && late_flow[channel_q] == tracked_q);

  for (genvar flow = 0; flow < FLOWS_PER_PORT; flow++) begin : g_link
    assign names_tracked[flow] = link_live[flow] && link_next[flow] == tracked_q;

    `JTG_PROVE(ListNextToListed,
               !names_tracked[flow] || (in_list && !at_head && FlowBits'(flow) != tracked_q))
  end

  `JTG_PROVE(ListNextFromListed, !link_live[tracked_q] || in_list)
  `JTG_PROVE(ListNextOnce, (names_tracked & (names_tracked - 1'b1)) == '0)

  // A purge of another cell keeps the link into the tracked cell, and a purge
  // of its predecessor moves that link to the cell before the purged one.
  logic [FlowBits-1:0] ahead;
  logic [FlowBits-1:0] ahead_of_purged;
  logic found_ahead;
  logic order_check_q;
  logic [FlowBits-1:0] order_entry_q;

  always_comb begin
    ahead = '0;
    found_ahead = 1'b0;
    ahead_of_purged = '0;
    for (int flow = 0; flow < FLOWS_PER_PORT; flow++) begin
      if (names_tracked[flow]) begin
        ahead = FlowBits'(flow);
        found_ahead = 1'b1;
      end
      if (link_live[flow] && link_next[flow] == choice_flow) begin
        ahead_of_purged = FlowBits'(flow);
      end
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (wheel_second_valid[channel] && wheel_second_flow[channel] == choice_flow) begin
        ahead_of_purged = wheel_flow[channel];
      end
      if (late_second_valid[channel] && late_second_flow[channel] == choice_flow) begin
        ahead_of_purged = late_flow[channel];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_check_q <= 1'b0;
      order_entry_q <= '0;
    end else begin
      order_check_q <= purge && !purged && found_ahead && !clear &&
                       (where_q == AtWheel || where_q == AtLate);
      order_entry_q <= (ahead == choice_flow) ? ahead_of_purged : ahead;
    end
  end

  `JTG_PROVE(ListPurgeKeepsOrder, !order_check_q || names_tracked[order_entry_q])

endmodule

bind jtg_sched jtg_sched_list_props #(
    .FLOWS_PER_PORT(FLOWS_PER_PORT)
) u_list_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .table_req_i        (table_req_i),
    .table_rsp_o        (table_rsp_o),
    .free_beats_i       (free_beats_i),
    .credit_ok_i        (credit_ok_i),
    .credit_next_ok_i   (credit_next_ok_i),
    .quiesce_i          (quiesce_i),
    .desc_ready_i       (desc_ready_i),
    .state_q            (u_run.state_q),
    .start              (start),
    .run_cycle_q        (run_cycle),
    .clear              (clear),
    .scan               (u_wheel.scan_q),
    .linked_q           (u_form.u_table.linked_q),
    .enable_q           (u_form.u_table.enable_q),
    .f1_valid_q         (u_form.f1_valid_q),
    .f1_flow_q          (u_form.f1_flow_q),
    .enable_pending_q   (u_form.u_table.enable_pending_q),
    .enable_flow_q      (u_form.u_table.enable_flow_q),
    .place              (u_form.f2_valid_q),
    .place_flow         (place_flow),
    .place_channel      (place_channel),
    .place_due          (place_due),
    .place_hold         (place_hold),
    .place_fine         (u_wheel.place_fine),
    .place_coarse       (u_wheel.place_coarse),
    .place_append       (u_wheel.place_append),
    .migrate_start      (u_wheel.migrate_start),
    .migrate_active_q   (u_wheel.migrate_active_q),
    .migrate_block_q    (u_wheel.migrate_block_q),
    .open_block_q       (u_wheel.open_block_q),
    .migrate_fine_q     (u_wheel.migrate_fine_q),
    .migrate_flow_q     (u_wheel.migrate_flow_q),
    .migrate_channel_q  (u_wheel.migrate_channel_q),
    .migrate_fine_slot_q({u_wheel.migrate_range, u_wheel.migrate_slot_q}),
    .merge_valid        (merge_valid),
    .merge_head         (merge_head),
    .merge_due          (merge_due),
    .wheel_valid        (wheel_valid),
    .wheel_flow         (wheel_flow),
    .wheel_due          (wheel_due),
    .late_valid         (late_valid),
    .late_flow          (late_flow),
    .late_due           (late_due),
    .entry_valid_q      (hold_valid),
    .item_flow          (item_flow),
    .move               (move),
    .move_flow          (move_flow),
    .pop_wheel          (pop_wheel),
    .pop_late           (pop_late),
    .wheel_second_valid (wheel_second_valid),
    .wheel_second_flow  (wheel_second_flow),
    .late_second_valid  (late_second_valid),
    .late_second_flow   (late_second_flow),
    .chose_q            (u_commit.chose_q),
    .commit             (commit),
    .choose             (choose),
    .drop               (drop),
    .stale              (stale),
    .sel_purge          (sel_purge),
    .choice_flow        (sel_flow),
    .choice_due         (sel_due),
    .link_live          (u_links.link_d),
    .link_next          (u_links.next_d)
);
