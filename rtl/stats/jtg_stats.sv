`include "jtg_assert.svh"

module jtg_stats
  import jtg_pkg::*;
  import jtg_stats_pkg::*;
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
    // from the checker bank
    input  logic                             update_valid_i,
    input  stat_update_t                     update_i,
    output logic                             update_hold_o,
    input  bank_event_t                      bank_event_i,
    // port events
    input  tx_event_t                        tx_event_i,
    input  rx_event_t                        rx_event_i,
    // registers
    input  latency_t                         hist_base_i,
    input  logic         [HistShiftBits-1:0] hist_shift_i,
    input  logic                             clear_i,
    output logic                             clear_busy_o,
    output logic                             clear_refused_o,
    input  logic                             clear_others_busy_i,
    input  logic                             snap_others_busy_i,
    output logic                             snap_busy_o,
    output logic                             snap_copying_o,
    output logic                             snap_done_o,
    output logic                             snap_refused_o,
    // indirect tables
    input  table_req_t                       table_req_i,
    output table_rsp_t                       table_rsp_o
);

  localparam int unsigned TableWaitBits = 8;

  logic snap_busy_q;
  cycle_t boundary_q;
  logic [BusyCountBits-1:0] busy_cycles_q;
  logic settled_q;
  logic tx_pending_q;
  logic class_pending_q;
  logic rx_pending_q;
  logic snap_done_q;
  logic snap_refused_q;
  logic clear_refused_q;

  logic snap_accept;
  logic clear_accept;
  logic bound_reached;
  logic update_post;
  logic rx_any;
  logic rx_post;
  logic copy_tx;
  logic copy_class;
  logic copy_rx;
  logic copy_complete;

  logic flow_snap_busy;
  logic init_busy;
  logic hist_post;
  logic class_valid;
  class_e class_seen;

  tx_flags_t tx_flags;
  rx_flags_t rx_flags;

  assign tx_flags = tx_flags_t'(tx_event_i);
  assign rx_flags = rx_flags_t'(rx_event_i);

  // snapshot boundary
  // A snapshot is refused while any bank clears, because a wipe step cannot be
  // placed on one side of the boundary while updates from before it are in flight.
  assign snap_accept = events_i.snapshot && !snap_busy_q && !snap_others_busy_i &&
      !clear_others_busy_i;
  assign bound_reached = (busy_cycles_q >= BusyCountBits'(SettleCycles));
  assign update_post = snap_busy_q && (update_i.arrival_cycle >= boundary_q);
  assign rx_any = rx_flags.received || rx_flags.header_error || rx_flags.framing_error ||
      rx_flags.crc_error || rx_flags.stale || rx_flags.misdelivered;
  assign rx_post = rx_any && (rx_flags.arrival_cycle >= boundary_q);

  // A clear is refused from an accepted firing until every bank has its copy,
  // since a record from before the boundary can still arrive after the clear.
  // A refused firing starts no copy, so it refuses no clear. The others' busy
  // flags include this bank's, so every bank takes the same decision.
  assign clear_accept = clear_i && !snap_busy_q && !snap_others_busy_i && !snap_accept;

  // each group is copied as the first later event reaches it, or once the bound
  // has passed
  assign copy_tx = tx_pending_q;
  assign copy_class = class_pending_q && (hist_post || bound_reached);
  assign copy_rx = rx_pending_q && (rx_post || bound_reached);
  assign copy_complete = snap_busy_q && !tx_pending_q && !class_pending_q && !rx_pending_q &&
      !flow_snap_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_busy_q     <= 1'b0;
      boundary_q      <= '0;
      busy_cycles_q   <= '0;
      settled_q       <= 1'b0;
      tx_pending_q    <= 1'b0;
      class_pending_q <= 1'b0;
      rx_pending_q    <= 1'b0;
      snap_done_q     <= 1'b0;
      snap_refused_q  <= 1'b0;
      clear_refused_q <= 1'b0;
    end else begin
      snap_done_q     <= copy_complete;
      snap_refused_q  <= events_i.snapshot && !snap_accept;
      clear_refused_q <= clear_i && !clear_accept;
      tx_pending_q    <= snap_accept;
      if (snap_accept) begin
        snap_busy_q     <= 1'b1;
        boundary_q      <= time_i.cycle;
        busy_cycles_q   <= BusyCountBits'(1);
        settled_q       <= 1'b0;
        class_pending_q <= 1'b1;
        rx_pending_q    <= 1'b1;
      end else begin
        if (copy_complete) begin
          snap_busy_q <= 1'b0;
        end
        if (snap_busy_q && !(&busy_cycles_q)) begin
          busy_cycles_q <= busy_cycles_q + 1'b1;
        end
        if ((update_valid_i && update_post) || bound_reached) begin
          settled_q <= 1'b1;
        end
        if (copy_class) begin
          class_pending_q <= 1'b0;
        end
        if (copy_rx) begin
          rx_pending_q <= 1'b0;
        end
      end
    end
  end

  assign snap_busy_o = snap_busy_q || snap_accept;
  assign snap_copying_o = snap_busy_q;
  assign snap_done_o = snap_done_q;
  assign snap_refused_o = snap_refused_q;
  assign clear_refused_o = clear_refused_q;

  // table requests
  typedef struct packed {
    table_kind_e               kind;
    table_e                    table_id;
    logic [TableIndexBits-1:0] index;
  } table_op_t;

  logic table_pending_q;
  logic table_issued_q;
  table_op_t table_op_q;
  logic [TableWaitBits-1:0] table_wait_q;
  table_rsp_t table_rsp_q;
  table_kind_e request_kind;
  logic table_go;
  logic table_flow_valid;
  logic table_grant;
  logic table_data_valid;
  flow_stats_t table_data;
  logic direct_issue;
  logic direct_read_q;
  logic direct_ready_q;
  logic [HistBins-1:0] hist_live_select_q;
  logic [HistBins-1:0] hist_snap_select_q;
  logic [NumPortCounters-1:0] port_live_select_q;
  logic [NumPortCounters-1:0] port_snap_select_q;
  hist_count_t hist_read;
  port_split_t port_read;
  port_split_t direct_value;
  port_split_t direct_value_q;
  port_count_t direct_count;

  always_comb begin
    if (table_req_i.write) begin
      request_kind = TableRefused;
    end else begin
      unique case (table_req_i.table_id)
        TableStatsLive: request_kind = TableFlowLive;
        TableStatsSnap: request_kind = TableFlowSnap;
        TableHistSnap, TableHistLive, TablePortCnt, TablePortSnap: request_kind = TableDirect;
        default: request_kind = TableRefused;
      endcase
    end
  end

  // tables wait for the initialization sweep
  assign table_go = table_pending_q && !init_busy;
  assign table_flow_valid = table_go && !table_issued_q &&
      ((table_op_q.kind == TableFlowLive) || (table_op_q.kind == TableFlowSnap));

  // Bins and port counters are read in three steps. The index is decoded
  // into one select register per entry and table, then the selected entry is
  // captured, then the response is formed. A decoder driven straight from
  // the index does not fit the cycle with the wide multiplexer behind it.
  assign direct_issue = table_go && !table_issued_q && (table_op_q.kind == TableDirect);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_live_select_q <= '0;
      hist_snap_select_q <= '0;
      port_live_select_q <= '0;
      port_snap_select_q <= '0;
    end else if (direct_issue) begin
      hist_live_select_q <= (table_op_q.table_id == TableHistLive) ?
          HistBins'(1) << table_op_q.index[HistBinBits-1:0] : '0;
      hist_snap_select_q <= (table_op_q.table_id == TableHistSnap) ?
          HistBins'(1) << table_op_q.index[HistBinBits-1:0] : '0;
      port_live_select_q <= (table_op_q.table_id == TablePortCnt) ?
          NumPortCounters'(1) << table_op_q.index[3:0] : '0;
      port_snap_select_q <= (table_op_q.table_id == TablePortSnap) ?
          NumPortCounters'(1) << table_op_q.index[3:0] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_read_q  <= 1'b0;
      direct_ready_q <= 1'b0;
    end else begin
      direct_read_q  <= direct_issue;
      direct_ready_q <= direct_read_q;
    end
  end

  always_comb begin
    direct_value = port_read;
    direct_value.low = direct_value.low | LowBits'(hist_read);
  end

  always_ff @(posedge clk_i) begin
    if (direct_read_q) begin
      direct_value_q <= direct_value;
    end
  end

  // a port counter's owed carry is settled on the way to the response
  assign direct_count = {
    direct_value_q.high + PortHighBits'(direct_value_q.carry), direct_value_q.low
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= 1'b0;
      table_issued_q  <= 1'b0;
      table_op_q      <= '0;
      table_wait_q    <= '0;
      table_rsp_q     <= '0;
    end else begin
      table_rsp_q.done <= 1'b0;
      if (table_req_i.valid && !table_pending_q) begin
        table_pending_q     <= 1'b1;
        table_issued_q      <= 1'b0;
        table_op_q.kind     <= request_kind;
        table_op_q.table_id <= table_req_i.table_id;
        table_op_q.index    <= table_req_i.index;
        table_wait_q        <= '0;
      end else if (table_pending_q) begin
        if (table_go) begin
          table_wait_q <= table_wait_q + 1'b1;
        end
        if (table_grant || direct_issue) begin
          table_issued_q <= 1'b1;
        end
        if (table_data_valid) begin
          table_pending_q   <= 1'b0;
          table_rsp_q.done  <= 1'b1;
          table_rsp_q.error <= 1'b0;
          table_rsp_q.data  <= flow_stats_words(table_data);
        end else if (direct_ready_q) begin
          table_pending_q   <= 1'b0;
          table_rsp_q.done  <= 1'b1;
          table_rsp_q.error <= 1'b0;
          table_rsp_q.data  <= TableDataBits'(direct_count);
        end else if (table_go && (table_op_q.kind == TableRefused)) begin
          table_pending_q   <= 1'b0;
          table_rsp_q.done  <= 1'b1;
          table_rsp_q.error <= 1'b1;
          table_rsp_q.data  <= '0;
        end
      end
    end
  end

  assign table_rsp_o = table_rsp_q;

  // flow counters
  flow_delta_t update_delta;

  always_comb begin
    update_delta.length        = update_i.length;
    update_delta.lost          = update_i.lost;
    update_delta.duplicated    = (update_i.cls == ClassDuplicate);
    update_delta.reordered     = (update_i.cls == ClassReordered);
    update_delta.beyond        = (update_i.cls == ClassBeyond);
    update_delta.misdelivered  = update_i.misdelivered;
    update_delta.bit_errors    = update_i.bit_errors;
    update_delta.latency_valid = update_i.latency_valid;
    update_delta.latency       = update_i.latency;
  end

  jtg_stats_flow #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_flow (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .update_valid_i    (update_valid_i),
      .update_flow_i     (update_i.flow[FlowBits-1:0]),
      .update_delta_i    (update_delta),
      .update_post_i     (update_post),
      .update_hold_o     (update_hold_o),
      .clear_i           (clear_accept),
      .clear_busy_o      (clear_busy_o),
      .init_busy_o       (init_busy),
      .snap_start_i      (snap_accept),
      .snap_settled_i    (settled_q),
      .snap_busy_o       (flow_snap_busy),
      .table_valid_i     (table_flow_valid),
      .table_snap_i      (table_op_q.kind == TableFlowSnap),
      .table_flow_i      (table_op_q.index[FlowBits-1:0]),
      .table_grant_o     (table_grant),
      .table_data_valid_o(table_data_valid),
      .table_data_o      (table_data)
  );

  // latency histogram
  jtg_stats_hist u_hist (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .update_valid_i        (update_valid_i),
      .update_class_i        (update_i.cls),
      .update_latency_valid_i(update_i.latency_valid),
      .update_latency_i      (update_i.latency),
      .update_post_i         (update_post),
      .hist_base_i           (hist_base_i),
      .hist_shift_i          (hist_shift_i),
      .class_valid_o         (class_valid),
      .class_o               (class_seen),
      .post_o                (hist_post),
      .wipe_live_i           (init_busy || clear_accept),
      .wipe_snap_i           (init_busy),
      .copy_i                (copy_class),
      .read_live_i           (hist_live_select_q),
      .read_snap_i           (hist_snap_select_q),
      .read_count_o          (hist_read)
  );

  // port counters
  jtg_stats_ports u_ports (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tx_event_i   (tx_flags),
      .rx_event_i   (rx_flags),
      .bank_event_i (bank_event_i),
      .class_valid_i(class_valid),
      .class_i      (class_seen),
      .wipe_live_i  (init_busy || clear_accept),
      .wipe_snap_i  (init_busy),
      .copy_tx_i    (copy_tx),
      .copy_class_i (copy_class),
      .copy_rx_i    (copy_rx),
      .copy_bank_i  (snap_accept),
      .read_live_i  (port_live_select_q),
      .read_snap_i  (port_snap_select_q),
      .read_count_o (port_read)
  );

  // inputs used only by assertions or by other units
  logic unused_inputs;

  assign unused_inputs = ^{time_i.epoch, time_i.now, events_i.start, events_i.stop,
      events_i.apply, table_req_i.data, update_i.flow};

  `JTG_ASSERT_STATIC(TxLayoutMatches, $bits(tx_flags_t) == $bits(tx_event_t))
  `JTG_ASSERT_STATIC(RxLayoutMatches, $bits(rx_flags_t) == $bits(rx_event_t))
  `JTG_ASSERT_STATIC(PortInRange, PORT < NUM_PORTS)
  `JTG_ASSERT_STATIC(FlowsPowerOfTwo, FLOWS_PER_PORT == (1 << FlowBits))
  `JTG_ASSERT(UpdateInBank, update_valid_i |-> (32'(update_i.flow) >> FlowBits) == PORT)
  `JTG_ASSERT(UpdateAfterArrival, update_valid_i |-> update_i.arrival_cycle < time_i.cycle)
  `JTG_ASSERT(RxEventAfterArrival, rx_any |-> rx_flags.arrival_cycle < time_i.cycle)
  `JTG_ASSERT(SnapshotWithinLimit,
              snap_busy_q |-> busy_cycles_q <= BusyCountBits'(SnapshotSweepLimit))
  `JTG_ASSERT(DirectReadInOrder, direct_read_q |-> table_pending_q && table_issued_q)
  `JTG_ASSERT(TableOneAtATime, table_req_i.valid |-> !table_pending_q)
  `JTG_ASSERT(TableWithinLimit, table_pending_q && !init_busy |-> !(&table_wait_q))
  `JTG_ASSERT(InitWithinSweep, init_busy |-> time_i.cycle < cycle_t'(InitCycles))
  `JTG_ASSERT(DoneAfterBusy, snap_done_q |-> !snap_busy_q)
  `JTG_ASSERT(NoClearDuringCopy, clear_accept |-> !snap_busy_q && !flow_snap_busy)
  `JTG_ASSERT(NoCopyDuringClear, snap_accept |-> !clear_busy_o)
  `JTG_ASSERT_KNOWN(EventsKnown, {events_i.snapshot, clear_i, table_req_i.valid})

endmodule
