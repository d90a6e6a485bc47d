`include "jtg_assert.svh"

module jtg_sched
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  time_word_t                       time_i,
    input  time_events_t                     events_i,
    input  logic                             init_done_i,
    input  logic                             ports_idle_i,
    // credit manager
    input  logic         [  NumChannels-1:0] credit_ok_i,
    input  logic         [  NumChannels-1:0] credit_next_ok_i,
    input  logic                             quiesce_i,
    output logic                             consume_valid_o,
    output channel_t                         consume_channel_o,
    output logic         [  NumChannels-1:0] offer_o,
    // builder
    output logic                             desc_valid_o,
    output desc_commit_t                     desc_o,
    output desc_store_t                      desc_store_o,
    input  logic                             desc_ready_i,
    input  logic                             accept_valid_i,
    input  accept_info_t                     accept_i,
    input  logic         [BeatCountBits-1:0] free_beats_i,
    output cycle_t                           run_cycle_o,
    output logic                             start_o,
    output logic                             running_o,
    output logic                             flushing_o,
    output logic                             apply_busy_o,
    output tx_event_t                        tx_event_o,
    // tables 1, 2 and 6
    input  table_req_t                       table_req_i,
    output table_rsp_t                       table_rsp_o
);

  localparam int unsigned SweepBits = sweep_bits(FLOWS_PER_PORT);
  localparam int unsigned WheelLinks = 4;
  localparam int unsigned MoveLinks = HoldingEntries + 1;
  localparam int unsigned MoveLink = WheelLinks + NumChannels;
  localparam int unsigned PurgeLink = MoveLink + MoveLinks;
  localparam int unsigned LinkWrites = PurgeLink + 1;
  localparam int unsigned LinkReads = 2;
  localparam int unsigned LinkClears = 2;
  localparam logic [15:0] FlowBase = 16'(PORT * FLOWS_PER_PORT);

  // run control and table routing
  logic [SweepBits-2:0] sweep_count;
  logic sweep;
  logic sweep_profiles;
  logic start;
  logic live;
  logic commit_live;
  logic live_next;
  logic clear;
  logic form_flush;
  logic view_flush;
  logic flushing;
  logic start_busy;
  cycle_t run_cycle;
  logic table_flow;
  logic table_profile;
  logic table_slip;
  flow_setup_t flow_write;
  profile_t profile_write;
  logic flow_done;
  logic [TableDataBits-1:0] flow_data;
  logic profile_done;
  logic profile_error;
  profile_t profile_data;
  logic slip_done;
  logic [4*SlipBits-1:0] slip_data;

  jtg_sched_run #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_run (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .events_i        (events_i),
      .init_done_i     (init_done_i),
      .ports_idle_i    (ports_idle_i),
      .sweep_o         (sweep),
      .sweep_index_o   (sweep_count),
      .sweep_profiles_o(sweep_profiles),
      .start_busy_i    (start_busy),
      .start_o         (start),
      .live_o          (live),
      .commit_live_o   (commit_live),
      .live_next_o     (live_next),
      .clear_o         (clear),
      .form_flush_o    (form_flush),
      .view_flush_o    (view_flush),
      .running_o       (running_o),
      .flushing_o      (flushing),
      .run_cycle_o     (run_cycle),
      .apply_busy_o    (apply_busy_o),
      .table_req_i     (table_req_i),
      .table_flow_o    (table_flow),
      .table_profile_o (table_profile),
      .table_slip_o    (table_slip),
      .flow_write_o    (flow_write),
      .profile_write_o (profile_write),
      .flow_done_i     (flow_done),
      .flow_data_i     (flow_data),
      .profile_done_i  (profile_done),
      .profile_error_i (profile_error),
      .profile_data_i  (profile_data),
      .slip_done_i     (slip_done),
      .slip_data_i     (slip_data),
      .table_rsp_o     (table_rsp_o)
  );

  assign run_cycle_o = run_cycle;
  assign start_o     = start;
  assign flushing_o  = flushing;

  // selection record, registered by the select stage
  logic sel_valid;
  channel_t sel_channel;
  logic [FlowBits-1:0] sel_flow;
  logic [FieldReads-1:0][FlowBits-1:0] sel_read_flow;
  cycle_t sel_due;
  logic [NumChannels-1:0] sel_wheel;
  logic [NumChannels-1:0] sel_late;
  logic sel_drop;
  logic sel_purge;
  logic [FlowBits-1:0] sel_prev;
  logic [NumChannels-1:0] sel_any;
  logic [PoppedPicks-1:0][NumChannels-1:0] sel_wheel_pick;
  logic [PoppedPicks-1:0][NumChannels-1:0] sel_late_pick;

  assign sel_any = sel_wheel | sel_late;

  // formation
  logic commit;
  logic stale;
  logic enabled;
  cycle_t enable_base;
  logic [17:0] enable_offset;
  logic forming;
  logic forming_drop;
  logic [FlowBits-1:0] forming_flow;
  channel_t forming_channel;
  logic [NumChannels-1:0] forming_channel_hot;
  cycle_t forming_due;
  delta_t successor_delta;
  logic successor_paced;
  cycle_t paced_due;
  logic profile_read;
  logic [ProfileBits-1:0] profile_index;
  logic [GapIntBits-1:0] profile_spread;
  profile_t profile_active;
  logic store_write;
  logic [FlowBits-1:0] store_flow;
  cell_info_t store_info;
  logic place;
  logic place_wheel;
  logic place_hold;
  logic place_view;
  logic [FlowBits-1:0] place_flow;
  channel_t place_channel;
  logic [NumChannels-1:0] place_channel_hot;
  cycle_t place_due;
  cycle_t place_wheel_due;
  logic zero_slip;
  logic [FlowBits-1:0] zero_slip_flow;
  logic [StaleReads-1:0][FlowBits-1:0] stale_read_flow;
  logic [StaleReads-1:0] stale_read;

  jtg_sched_form #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_form (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sweep_i              (sweep),
      .sweep_flow_i         (sweep_count[FlowBits-1:0]),
      .running_i            (live),
      .flush_i              (form_flush),
      .view_flush_i         (view_flush),
      .choose_i             (commit),
      .choose_flow_i        (sel_flow),
      .choose_read_flow_i   (sel_read_flow),
      .choose_due_i         (sel_due),
      .free_beats_i         (free_beats_i),
      .stale_o              (stale),
      .enabled_o            (enabled),
      .successor_delta_o    (successor_delta),
      .successor_paced_o    (successor_paced),
      .paced_due_o          (paced_due),
      .enable_base_o        (enable_base),
      .enable_offset_o      (enable_offset),
      .forming_o            (forming),
      .forming_drop_o       (forming_drop),
      .forming_flow_o       (forming_flow),
      .forming_channel_o    (forming_channel),
      .forming_channel_hot_o(forming_channel_hot),
      .forming_due_o        (forming_due),
      .start_i              (start),
      .start_busy_o         (start_busy),
      .profile_read_o       (profile_read),
      .profile_index_o      (profile_index),
      .profile_spread_i     (profile_spread),
      .profile_i            (profile_active),
      .store_write_o        (store_write),
      .store_flow_o         (store_flow),
      .store_info_o         (store_info),
      .place_o              (place),
      .place_wheel_o        (place_wheel),
      .place_hold_o         (place_hold),
      .place_view_o         (place_view),
      .place_flow_o         (place_flow),
      .place_channel_o      (place_channel),
      .place_channel_hot_o  (place_channel_hot),
      .place_due_o          (place_due),
      .place_wheel_due_o    (place_wheel_due),
      .table_i              (table_flow),
      .table_write_i        (table_req_i.write),
      .table_flow_i         (table_req_i.index[FlowBits-1:0]),
      .table_setup_i        (flow_write),
      .table_done_o         (flow_done),
      .table_data_o         (flow_data),
      .zero_slip_o          (zero_slip),
      .zero_slip_flow_o     (zero_slip_flow),
      .stale_read_flow_i    (stale_read_flow),
      .stale_read_o         (stale_read)
  );

  jtg_sched_profile u_profile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sweep_i       (sweep_profiles),
      .sweep_index_i (sweep_count[ProfileBits-1:0]),
      .apply_i       (events_i.apply),
      .form_read_i   (profile_read),
      .form_index_i  (profile_index),
      .form_spread_o (profile_spread),
      .form_profile_o(profile_active),
      .table_i       (table_profile),
      .table_write_i (table_req_i.write),
      .table_index_i (table_req_i.index[ProfileBits:0]),
      .table_data_i  (profile_write),
      .table_done_o  (profile_done),
      .table_error_o (profile_error),
      .table_data_o  (profile_data)
  );

  jtg_sched_slip #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_slip (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_i      (sweep),
      .sweep_flow_i (sweep_count[FlowBits-1:0]),
      .accept_i     (accept_valid_i),
      .accept_flow_i(accept_i.flow[FlowBits-1:0]),
      .accept_slip_i(accept_i.slip),
      .zero_i       (zero_slip),
      .zero_flow_i  (zero_slip_flow),
      .table_i      (table_slip),
      .table_flow_i (table_req_i.index[FlowBits-1:0]),
      .table_done_o (slip_done),
      .table_data_o (slip_data)
  );

  // next pointers
  logic [LinkWrites-1:0] link_write;
  logic [LinkWrites-1:0][FlowBits-1:0] link_flow;
  logic [LinkWrites-1:0][FlowBits-1:0] link_next;
  logic [LinkWrites-1:0] link_live;
  logic [LinkClears-1:0] link_unlink;
  logic [LinkClears-1:0][FlowBits-1:0] link_unlink_flow;
  logic [LinkReads-1:0][FlowBits-1:0] link_read_flow;
  logic [LinkReads-1:0][FlowBits-1:0] link_read_next;
  logic [FlowBits-1:0] purge_flow;
  logic purge_linked;
  logic [FlowBits-1:0] purge_found;

  jtg_sched_links #(
      .FLOWS (FLOWS_PER_PORT),
      .WRITES(LinkWrites),
      .READS (LinkReads),
      .CLEARS(LinkClears)
  ) u_links (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .write_i      (link_write),
      .write_flow_i (link_flow),
      .write_next_i (link_next),
      .write_live_i (link_live),
      .unlink_i     (link_unlink),
      .unlink_flow_i(link_unlink_flow),
      .read_flow_i  (link_read_flow),
      .read_next_o  (link_read_next),
      .search_flow_i(purge_flow),
      .search_hit_o (purge_linked),
      .search_prev_o(purge_found)
  );

  // wheel
  logic [NumChannels-1:0] merge_valid;
  logic [NumChannels-1:0][FlowBits-1:0] merge_head;
  logic [NumChannels-1:0][FlowBits-1:0] merge_second;
  logic [NumChannels-1:0][FlowBits-1:0] merge_tail;
  cycle_t merge_due;
  logic migrating;

  jtg_sched_wheel #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_wheel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .start_i        (start),
      .live_next_i    (live_next),
      .place_i        (place_wheel),
      .place_flow_i   (place_flow),
      .place_channel_i(place_channel),
      .place_due_i    (place_wheel_due),
      .merge_valid_o  (merge_valid),
      .merge_head_o   (merge_head),
      .merge_second_o (merge_second),
      .merge_tail_o   (merge_tail),
      .merge_due_o    (merge_due),
      .link_write_o   (link_write[WheelLinks-1:0]),
      .link_flow_o    (link_flow[WheelLinks-1:0]),
      .link_next_o    (link_next[WheelLinks-1:0]),
      .walk_o         (link_unlink[1]),
      .walk_flow_o    (link_read_flow[1]),
      .walk_next_i    (link_read_next[1]),
      .migrating_o    (migrating)
  );

  // refill of a queue's second
  logic [FlowBits-1:0] refill_next;
  cycle_t refill_due;

  assign refill_next = link_read_next[0];

  // channel queues
  logic [NumChannels-1:0] move;
  logic [NumChannels-1:0][FlowBits-1:0] move_flow;
  cycle_t [NumChannels-1:0] move_due;
  logic [MoveLinks-1:0] move_item;
  logic [MoveLinks-1:0][FlowBits-1:0] item_flow;
  channel_t [MoveLinks-1:0] item_channel;
  logic [NumChannels-1:0] pop_wheel;
  logic [NumChannels-1:0] pop_late;
  logic [NumChannels-1:0] refill;
  logic [NumChannels-1:0][FlowBits-1:0] refill_flow;
  logic [NumChannels-1:0] wheel_valid;
  logic [NumChannels-1:0][FlowBits-1:0] wheel_flow;
  cycle_t [NumChannels-1:0] wheel_due;
  logic [NumChannels-1:0] late_valid;
  logic [NumChannels-1:0][FlowBits-1:0] late_flow;
  cycle_t [NumChannels-1:0] late_due;
  logic [NumChannels-1:0] late_link;
  logic [NumChannels-1:0][FlowBits-1:0] late_tail;
  cycle_t [NumChannels-1:0] wheel_second_due;
  logic [NumChannels-1:0][PoppedPicks-1:0] wheel_two_pick;
  cycle_t [NumChannels-1:0] late_second_due;
  logic [NumChannels-1:0] late_moved;
  logic [NumChannels-1:0] move_stale;
  logic [NumChannels-1:0] wheel_stale;
  logic [NumChannels-1:0] late_stale;
  logic [NumChannels-1:0] wheel_second_valid;
  logic [NumChannels-1:0][FlowBits-1:0] wheel_second_flow;
  logic [NumChannels-1:0] late_second_valid;
  logic [NumChannels-1:0][FlowBits-1:0] late_second_flow;
  logic [NumChannels-1:0] wheel_refill;
  logic [NumChannels-1:0] late_refill;
  logic purge;
  logic [NumChannels-1:0] purge_second;
  logic [NumChannels-1:0] purge_tail;
  logic [NumChannels-1:0][FlowBits-1:0] purge_head;
  logic [NumChannels-1:0] purge_append;
  logic [NumChannels-1:0][FlowBits-1:0] purge_append_head;
  logic choose;
  logic drop;
  logic dropped;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    localparam int unsigned WheelLink = WheelLinks + channel;

    jtg_sched_queue #(
        .FLOWS_PER_PORT(FLOWS_PER_PORT)
    ) u_queue (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .clear_i           (clear),
        .merge_i           (merge_valid[channel]),
        .merge_head_i      (merge_head[channel]),
        .merge_second_i    (merge_second[channel]),
        .merge_tail_i      (merge_tail[channel]),
        .merge_due_i       (merge_due),
        .move_i            (move[channel]),
        .move_flow_i       (move_flow[channel]),
        .move_due_i        (move_due[channel]),
        .sel_late_i        (sel_late[channel]),
        .pop_wheel_i       (pop_wheel[channel]),
        .pop_late_i        (pop_late[channel]),
        .purge_i            (purge),
        .purge_flow_i       (sel_flow),
        .purge_prev_i       (sel_prev),
        .purge_second_o     (purge_second[channel]),
        .purge_tail_o       (purge_tail[channel]),
        .purge_head_o       (purge_head[channel]),
        .purge_append_o     (purge_append[channel]),
        .purge_append_head_o(purge_append_head[channel]),
        .refill_o          (refill[channel]),
        .refill_flow_o     (refill_flow[channel]),
        .wheel_refill_o    (wheel_refill[channel]),
        .late_refill_o     (late_refill[channel]),
        .refill_next_i     (refill_next),
        .refill_due_i      (refill_due),
        .wheel_valid_o     (wheel_valid[channel]),
        .wheel_flow_o      (wheel_flow[channel]),
        .wheel_due_o       (wheel_due[channel]),
        .late_valid_o      (late_valid[channel]),
        .late_flow_o       (late_flow[channel]),
        .late_due_o        (late_due[channel]),
        .wheel_second_due_o(wheel_second_due[channel]),
        .wheel_two_pick_o  (wheel_two_pick[channel]),
        .late_second_due_o (late_second_due[channel]),
        .wheel_second_valid_o(wheel_second_valid[channel]),
        .wheel_second_flow_o (wheel_second_flow[channel]),
        .late_second_valid_o (late_second_valid[channel]),
        .late_second_flow_o  (late_second_flow[channel]),
        .late_head_moved_o (late_moved[channel]),
        .head_stale_i      (stale_read[StaleWheel+channel]),
        .late_head_stale_i (stale_read[StaleLate+channel]),
        .merge_stale_i     (stale_read[StaleMerge+channel]),
        .second_stale_i    (stale_read[StaleSecond]),
        .move_stale_i      (move_stale[channel]),
        .wheel_stale_o     (wheel_stale[channel]),
        .late_stale_o      (late_stale[channel]),
        .link_wheel_o      (link_write[WheelLink]),
        .link_wheel_flow_o (link_flow[WheelLink]),
        .link_wheel_next_o (link_next[WheelLink]),
        .late_link_o       (late_link[channel]),
        .late_tail_o       (late_tail[channel])
    );
  end

  // holding set
  logic [HoldingEntries-1:0] hold_valid;
  logic [HoldingEntries-1:0][FlowBits-1:0] hold_flow;
  channel_t [HoldingEntries-1:0] hold_channel;
  logic [HoldingEntries-1:0][NumChannels-1:0] hold_channel_hot;
  cycle_t [HoldingEntries-1:0] hold_due;
  logic [HoldingEntries-1:0][HoldingEntries-1:0] hold_older;
  logic [HoldingEntries-1:0] hold_free;
  logic [HoldingEntries-1:0] hold_stale;

  jtg_sched_hold #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .place_i            (place_hold),
      .place_flow_i       (place_flow),
      .place_channel_i    (place_channel),
      .place_channel_hot_i(place_channel_hot),
      .place_due_i        (place_due),
      .move_i             (move_item),
      .stale_i            (stale_read[StaleItem+:HoldItems]),
      .valid_o            (hold_valid),
      .flow_o             (hold_flow),
      .channel_o          (hold_channel),
      .channel_hot_o      (hold_channel_hot),
      .due_o              (hold_due),
      .older_o            (hold_older),
      .free_o             (hold_free),
      .stale_o            (hold_stale)
  );

  // flows whose stale bits the flags of the next cycle take
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_stale_read
    assign stale_read_flow[StaleWheel+channel] = wheel_flow[channel];
    assign stale_read_flow[StaleLate+channel]  = late_flow[channel];
    assign stale_read_flow[StaleMerge+channel] = merge_head[channel];
  end

  for (genvar index = 0; index < HoldingEntries; index++) begin : g_stale_read_hold
    assign stale_read_flow[StaleItem+index] = hold_flow[index];
  end

  assign stale_read_flow[StaleSecond] = link_read_flow[0];
  assign stale_read_flow[StalePurge] = purge_flow;
  assign stale_read_flow[StaleItem+HoldingEntries] = place_flow;

  // Purge of a stale cell behind the head or at a head that is not offered: the drop commits
  // from registers, so the queues and the link request take it early in the cycle.
  logic purge_after;
  logic purge_without;
  logic [FlowBits-1:0] purge_cand_flow;
  cycle_t purge_due;
  logic [FlowBits-1:0] purge_prev;
  logic [NumChannels-1:0] purge_wheel;
  logic [NumChannels-1:0] purge_late;
  channel_t purge_channel;
  logic purge_hold;

  jtg_sched_purge #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_purge (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (start),
      .clear_i             (clear),
      .write_i             (zero_slip),
      .write_flow_i        (zero_slip_flow),
      .place_i             (place),
      .place_flow_i        (place_flow),
      .place_due_i         (place_due),
      .flow_o              (purge_flow),
      .stale_i             (stale_read[StalePurge]),
      .linked_i            (purge_linked),
      .prev_i              (purge_found),
      .wheel_valid_i       (wheel_valid),
      .wheel_flow_i        (wheel_flow),
      .late_valid_i        (late_valid),
      .late_flow_i         (late_flow),
      .wheel_second_valid_i(wheel_second_valid),
      .wheel_second_flow_i (wheel_second_flow),
      .late_second_valid_i (late_second_valid),
      .late_second_flow_i  (late_second_flow),
      .sel_wheel_i         (sel_wheel),
      .sel_late_i          (sel_late),
      .drop_commit_i       (drop),
      .after_choice_o      (purge_after),
      .without_choice_o    (purge_without),
      .cand_flow_o         (purge_cand_flow),
      .cand_due_o          (purge_due),
      .cand_prev_o         (purge_prev),
      .cand_wheel_o        (purge_wheel),
      .cand_late_o         (purge_late),
      .cand_channel_o      (purge_channel),
      .hold_i              (purge_hold)
  );

  assign purge = drop && sel_purge && sel_any == '0;

  // the cell before the purged one takes its pointer, or the head of a merge or move of this
  // cycle behind a purged tail
  logic purge_at_second;
  logic purge_at_tail;
  logic purge_appended;
  logic [FlowBits-1:0] purge_entry;
  logic [FlowBits-1:0] purge_value;

  always_comb begin
    purge_entry = sel_prev;
    purge_value = link_read_next[0];
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (purge_second[channel]) purge_entry = purge_head[channel];
      if (purge_append[channel]) purge_value = purge_append_head[channel];
    end
  end

  assign purge_at_second = purge_second != '0;
  assign purge_at_tail = purge_tail != '0;
  assign purge_appended = purge_append != '0;

  assign link_write[PurgeLink] = purge;
  assign link_flow[PurgeLink] = purge_entry;
  assign link_next[PurgeLink] = purge_value;
  assign link_live = {!purge_at_tail || purge_appended, {(LinkWrites - 1) {1'b1}}};

  assign link_unlink[0] = commit;
  assign link_unlink_flow[0] = sel_flow;
  assign link_unlink_flow[1] = link_read_flow[1];

  // order stage, for a commit two cycles later
  item_set_t [OrderItems-1:0] ahead;
  item_set_t [OrderItems-1:0] ahead_move;
  item_set_t eligible_now;
  item_set_t eligible_next;
  item_set_t popped_ahead;
  item_set_t popped_behind;
  logic popped_next;
  cycle_t popped_due;

  jtg_sched_order #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_order (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .wheel_valid_i     (wheel_valid),
      .wheel_due_i       (wheel_due),
      .wheel_second_due_i(wheel_second_due),
      .wheel_two_pick_i  (wheel_two_pick),
      .merge_due_i       (merge_due),
      .late_due_i        (late_due),
      .late_second_due_i (late_second_due),
      .wheel_refill_i    (wheel_refill),
      .late_refill_i     (late_refill),
      .refill_due_i      (refill_due),
      .sel_wheel_i       (sel_wheel),
      .sel_late_i        (sel_late),
      .sel_wheel_pick_i  (sel_wheel_pick),
      .sel_late_pick_i   (sel_late_pick),
      .hold_due_i        (hold_due),
      .hold_free_i       (hold_free),
      .placed_due_i      (place_due),
      .forming_due_i     (forming_due),
      .commit_i          (commit),
      .commit_due_i      (sel_due),
      .successor_delta_i (successor_delta),
      .successor_paced_i (successor_paced),
      .paced_due_i       (paced_due),
      .enable_base_i     (enable_base),
      .enable_offset_i   (enable_offset),
      .before_o          (ahead),
      .before_move_o     (ahead_move),
      .eligible_now_o    (eligible_now),
      .eligible_next_o   (eligible_next),
      .popped_ahead_o    (popped_ahead),
      .popped_behind_o   (popped_behind),
      .popped_next_o     (popped_next),
      .popped_due_o      (popped_due)
  );

  // select stage, for a commit in the next cycle
  jtg_sched_select #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_select (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear),
      .before_i             (ahead),
      .before_move_i        (ahead_move),
      .eligible_now_i       (eligible_now),
      .eligible_next_i      (eligible_next),
      .wheel_valid_i        (wheel_valid),
      .wheel_flow_i         (wheel_flow),
      .wheel_due_i          (wheel_due),
      .late_valid_i         (late_valid),
      .late_flow_i          (late_flow),
      .late_due_i           (late_due),
      .late_moved_i         (late_moved),
      .wheel_second_valid_i (wheel_second_valid),
      .wheel_second_flow_i  (wheel_second_flow),
      .late_second_valid_i  (late_second_valid),
      .late_second_flow_i   (late_second_flow),
      .popped_ahead_i       (popped_ahead),
      .popped_behind_i      (popped_behind),
      .popped_next_i        (popped_next),
      .popped_due_i         (popped_due),
      .hold_valid_i         (hold_valid),
      .hold_flow_i          (hold_flow),
      .hold_channel_i       (hold_channel),
      .hold_channel_hot_i   (hold_channel_hot),
      .hold_due_i           (hold_due),
      .hold_older_i         (hold_older),
      .placed_i             (place_view),
      .placed_flow_i        (place_flow),
      .placed_channel_i     (place_channel),
      .placed_channel_hot_i (place_channel_hot),
      .placed_due_i         (place_due),
      .forming_i            (forming),
      .forming_drop_i       (forming_drop),
      .forming_flow_i       (forming_flow),
      .forming_channel_i    (forming_channel),
      .forming_channel_hot_i(forming_channel_hot),
      .forming_due_i        (forming_due),
      .credit_next_ok_i     (credit_next_ok_i),
      .choose_i             (choose),
      .choose_stale_i       (stale),
      .drop_i               (drop),
      .dropped_i            (dropped),
      .purge_after_i        (purge_after),
      .purge_without_i      (purge_without),
      .purge_flow_i         (purge_cand_flow),
      .purge_due_i          (purge_due),
      .purge_prev_i         (purge_prev),
      .purge_wheel_i        (purge_wheel),
      .purge_late_i         (purge_late),
      .purge_channel_i      (purge_channel),
      .purge_hold_o         (purge_hold),
      .wheel_stale_i        (wheel_stale),
      .late_stale_i         (late_stale),
      .hold_stale_i         (hold_stale),
      .item_stale_i         (stale_read[StaleItem+:HoldItems]),
      .move_stale_o         (move_stale),
      .offer_o              (offer_o),
      .move_o               (move),
      .move_flow_o          (move_flow),
      .move_due_o           (move_due),
      .move_item_o          (move_item),
      .item_flow_o          (item_flow),
      .item_channel_o       (item_channel),
      .sel_valid_o          (sel_valid),
      .sel_channel_o        (sel_channel),
      .sel_flow_o           (sel_flow),
      .sel_read_flow_o      (sel_read_flow),
      .sel_due_o            (sel_due),
      .sel_wheel_o          (sel_wheel),
      .sel_late_o           (sel_late),
      .sel_drop_o           (sel_drop),
      .sel_purge_o          (sel_purge),
      .sel_wheel_pick_o     (sel_wheel_pick),
      .sel_late_pick_o      (sel_late_pick),
      .sel_prev_o           (sel_prev)
  );

  // commit stage with the cell and due stores
  jtg_sched_commit #(
      .FLOW_BASE     (FlowBase),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .running_i         (commit_live),
      .credit_ok_i       (credit_ok_i),
      .quiesce_i         (quiesce_i),
      .consume_valid_o   (consume_valid_o),
      .consume_channel_o (consume_channel_o),
      .sel_valid_i       (sel_valid),
      .sel_channel_i     (sel_channel),
      .sel_flow_i        (sel_flow),
      .sel_due_i         (sel_due),
      .sel_wheel_i       (sel_wheel),
      .sel_late_i        (sel_late),
      .sel_drop_i        (sel_drop),
      .sel_purge_i       (sel_purge),
      .stale_i           (stale),
      .commit_o          (commit),
      .choose_o          (choose),
      .drop_o            (drop),
      .dropped_o         (dropped),
      .pop_wheel_o       (pop_wheel),
      .pop_late_o        (pop_late),
      .desc_valid_o      (desc_valid_o),
      .desc_o            (desc_o),
      .desc_store_o      (desc_store_o),
      .desc_ready_i      (desc_ready_i),
      .tx_event_o        (tx_event_o),
      .store_write_i     (store_write),
      .store_flow_i      (store_flow),
      .store_info_i      (store_info),
      .place_i           (place),
      .place_flow_i      (place_flow),
      .place_due_i       (place_due),
      .refill_i          (refill),
      .refill_flow_i     (refill_flow),
      .refill_read_flow_o(link_read_flow[0]),
      .refill_next_i     (refill_next),
      .refill_due_o      (refill_due),
      .move_item_i       (move_item),
      .item_flow_i       (item_flow),
      .item_channel_i    (item_channel),
      .late_link_i       (late_link),
      .late_tail_i       (late_tail),
      .move_link_o       (link_write[PurgeLink-1:MoveLink]),
      .move_link_flow_o  (link_flow[PurgeLink-1:MoveLink]),
      .move_link_next_o  (link_next[PurgeLink-1:MoveLink])
  );

  // unused inputs of the shared interface
  logic unused;

  assign unused = ^{time_i, accept_i.flow[15:FlowBits], migrating,
                    table_req_i.index[TableIndexBits-1:FlowBits], enabled};

  `JTG_ASSERT_STATIC(FlowsPowerOfTwo, FLOWS_PER_PORT == (1 << FlowBits))
  `JTG_ASSERT_STATIC(PortInRange, PORT < NUM_PORTS)
  `JTG_ASSERT(CommitDueReached, commit |-> !cycle_lt(run_cycle + cycle_t'(ChoiceLead), sel_due))

  // every copy of the run cycle in step with it, and the scan flag with the sign compare it
  // replaces
  `JTG_ASSERT(PlaceHorizonInStep, u_form.place_horizon == run_cycle + cycle_t'(PlacementThreshold))
  `JTG_ASSERT(ScanSlotInStep, u_wheel.scan_slot == run_cycle + cycle_t'(ScanLead))
  `JTG_ASSERT(ScanFlagInStep, u_wheel.scan_q == (live && !cycle_lt(run_cycle + cycle_t'(ScanLead),
                                                                   ScanFirstSlot)))
  `JTG_ASSERT(
      OrderHorizonsInStep,
      u_order.horizon_now == run_cycle + cycle_t'(ChoiceLead) + cycle_t'(1) && u_order.horizon_next == run_cycle + cycle_t'(ChoiceLead) + cycle_t'(2))
  `JTG_ASSERT(EnableBaseInStep, u_form.enable_base == run_cycle + cycle_t'(PlacementDelay))
  `JTG_ASSERT(
      PacedBaseInStep,
      u_form.u_fields.paced_base == run_cycle && u_form.u_fields.paced_upper_base == run_cycle + cycle_t'(64))

  // the popped cell is the selected one
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_pop
    `JTG_ASSERT(PopWheelSelected,
                pop_wheel[channel] |-> wheel_valid[channel] && wheel_flow[channel] == sel_flow)
    `JTG_ASSERT(PopLateSelected,
                pop_late[channel] |-> late_valid[channel] ?
                late_flow[channel] == sel_flow : move[channel] && move_flow[channel] == sel_flow)
  end

  // a drop pops a queue whose refill has landed
  `JTG_ASSERT(DropPopsSettledQueue, drop |-> ((pop_wheel & wheel_refill) | (pop_late & late_refill)) == '0)

  // a purge finds its cell in one queue, never at a head
  `JTG_ASSERT(PurgeInOneQueue, purge |-> $onehot0(purge_second) && $onehot0(purge_tail))
  `JTG_ASSERT(PurgeFound, purge && !purge_at_second |-> u_links.link_d[sel_prev] &&
              u_links.next_d[sel_prev] == sel_flow)

  // a refill reads a next pointer that no port writes in that cycle
  for (genvar port = 0; port < LinkWrites; port++) begin : g_refill_link
    `JTG_ASSERT(RefillReadsSettledLink,
                |refill |-> !(link_write[port] && link_flow[port] == link_read_flow[0]))
  end

endmodule
