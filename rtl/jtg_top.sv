`include "jtg_assert.svh"

module jtg_top
  import jtg_pkg::*;
  import jtg_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    parameter int unsigned WINDOW = DefaultWindow
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [  AxilAddrBits-1:0]               s_axil_awaddr_i,
    input  logic [               2:0]               s_axil_awprot_i,
    input  logic                                    s_axil_awvalid_i,
    output logic                                    s_axil_awready_o,
    input  logic [  AxilDataBits-1:0]               s_axil_wdata_i,
    input  logic [AxilDataBits/8-1:0]               s_axil_wstrb_i,
    input  logic                                    s_axil_wvalid_i,
    output logic                                    s_axil_wready_o,
    output logic [               1:0]               s_axil_bresp_o,
    output logic                                    s_axil_bvalid_o,
    input  logic                                    s_axil_bready_i,
    input  logic [  AxilAddrBits-1:0]               s_axil_araddr_i,
    input  logic [               2:0]               s_axil_arprot_i,
    input  logic                                    s_axil_arvalid_i,
    output logic                                    s_axil_arready_o,
    output logic [  AxilDataBits-1:0]               s_axil_rdata_o,
    output logic [               1:0]               s_axil_rresp_o,
    output logic                                    s_axil_rvalid_o,
    input  logic                                    s_axil_rready_i,
    output logic [     NUM_PORTS-1:0][BeatBits-1:0] tx_tdata_o,
    output logic [     NUM_PORTS-1:0][KeepBits-1:0] tx_tkeep_o,
    output logic [     NUM_PORTS-1:0]               tx_tlast_o,
    output logic [     NUM_PORTS-1:0]               tx_tvalid_o,
    input  logic [     NUM_PORTS-1:0]               tx_tready_i,
    input  logic [     NUM_PORTS-1:0][BeatBits-1:0] rx_tdata_i,
    input  logic [     NUM_PORTS-1:0][KeepBits-1:0] rx_tkeep_i,
    input  logic [     NUM_PORTS-1:0]               rx_tlast_i,
    input  logic [     NUM_PORTS-1:0]               rx_tvalid_i,
    output logic [     NUM_PORTS-1:0]               rx_tready_o,
    input  logic [              15:0]               credit_tdata_i,
    input  logic                                    credit_tvalid_i,
    output logic                                    credit_tready_o,
    output logic                                    irq_o
);

  // reset
  logic rst_n;

  jtg_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ignored bus inputs
  logic unused_bus_inputs;

  assign unused_bus_inputs = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_wstrb_i};

  // time base
  time_word_t time_now;
  time_word_t time_ahead;
  time_t step_history[StepHistory];
  time_events_t events;
  time_events_t armed;
  logic inc_commit;
  logic [IncBits-1:0] inc;
  logic step;
  time_t step_value;
  time_events_t arm;
  time_t start_time;
  time_t stop_time;
  time_t apply_time;
  time_t snapshot_time;

  jtg_timebase u_timebase (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .inc_commit_i   (inc_commit),
      .inc_i          (inc),
      .step_i         (step),
      .step_value_i   (step_value),
      .arm_i          (arm),
      .start_time_i   (start_time),
      .stop_time_i    (stop_time),
      .apply_time_i   (apply_time),
      .snapshot_time_i(snapshot_time),
      .time_o         (time_now),
      .time_ahead_o   (time_ahead),
      .step_history_o (step_history),
      .events_o       (events),
      .armed_o        (armed)
  );

  // initialization sweep, done from cycle InitCycles on
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (time_ahead.cycle == cycle_t'(InitCycles)) begin
      init_done_q <= 1'b1;
    end
  end

  // per-port wiring
  time_t tx_corr[NUM_PORTS];
  time_t rx_corr[NUM_PORTS];
  latency_t hist_base[NUM_PORTS];
  logic [HistShiftBits-1:0] hist_shift[NUM_PORTS];
  logic [DrainTimerBits-1:0] drain_time[NUM_PORTS];
  logic [NUM_PORTS-1:0] resync;
  credit_t credit_init[NUM_PORTS][NumChannels];
  logic [StarveTimerBits-1:0] starve_timeout[NUM_PORTS][NumChannels];
  credit_t credit_count[NUM_PORTS][NumChannels];
  resync_phase_e resync_phase[NUM_PORTS];
  logic clear_stats;

  table_req_t sched_table_req[NUM_PORTS];
  table_rsp_t sched_table_rsp[NUM_PORTS];
  table_req_t checker_table_req[NUM_PORTS];
  table_rsp_t checker_table_rsp[NUM_PORTS];
  table_req_t stats_table_req[NUM_PORTS];
  table_rsp_t stats_table_rsp[NUM_PORTS];

  logic [NumChannels-1:0] credit_ok[NUM_PORTS];
  logic [NumChannels-1:0] credit_next_ok[NUM_PORTS];
  logic [NUM_PORTS-1:0] quiesce;
  logic [NUM_PORTS-1:0] consume_valid;
  channel_t consume_channel[NUM_PORTS];
  logic [NumChannels-1:0] offer[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_idle;
  logic ports_idle;
  logic [NUM_PORTS-1:0] credit_overflow;
  logic credit_overflow_error;
  logic credit_starved_error;

  cycle_t run_cycle[NUM_PORTS];
  logic [NUM_PORTS-1:0] run_start;
  logic [NUM_PORTS-1:0] running;
  logic [NUM_PORTS-1:0] flushing;
  logic [NUM_PORTS-1:0] apply_busy;

  logic record_valid[NUM_PORTS];
  rx_record_t record[NUM_PORTS];
  rx_event_t rx_event[NUM_PORTS];
  logic slow_valid[NUM_PORTS];
  rx_record_t slow_record[NUM_PORTS];
  logic slow_release[NUM_PORTS];
  bank_event_t slow_bank_event[NUM_PORTS];
  bank_event_t bank_event[NUM_PORTS];

  logic [NUM_PORTS-1:0] clear_busy;
  logic [NUM_PORTS-1:0] clear_refused;
  logic [NUM_PORTS-1:0] snap_busy;
  logic [NUM_PORTS-1:0] snap_copying;
  logic [NUM_PORTS-1:0] snap_done;
  logic [NUM_PORTS-1:0] snap_refused;
  logic [NUM_PORTS-1:0] checker_init_done;

  // control
  logic [NumErrors-1:0] error_set;

  jtg_control #(
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .WINDOW        (WINDOW)
  ) u_control (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .time_i             (time_now),
      .run_cycle_i        (run_cycle[0]),
      .init_done_i        (init_done_q),
      .running_i          (|running),
      .flushing_i         (|flushing),
      .armed_i            (armed),
      .snap_busy_i        (|snap_busy),
      .clear_busy_i       (|clear_busy),
      .apply_busy_i       (|apply_busy),
      .error_set_i        (error_set),
      .credit_count_i     (credit_count),
      .resync_phase_i     (resync_phase),
      .inc_commit_o       (inc_commit),
      .inc_o              (inc),
      .step_o             (step),
      .step_value_o       (step_value),
      .arm_o              (arm),
      .start_time_o       (start_time),
      .stop_time_o        (stop_time),
      .apply_time_o       (apply_time),
      .snapshot_time_o    (snapshot_time),
      .clear_stats_o      (clear_stats),
      .tx_corr_o          (tx_corr),
      .rx_corr_o          (rx_corr),
      .hist_base_o        (hist_base),
      .hist_shift_o       (hist_shift),
      .drain_time_o       (drain_time),
      .resync_o           (resync),
      .credit_init_o      (credit_init),
      .starve_timeout_o   (starve_timeout),
      .sched_table_req_o  (sched_table_req),
      .sched_table_rsp_i  (sched_table_rsp),
      .checker_table_req_o(checker_table_req),
      .checker_table_rsp_i(checker_table_rsp),
      .stats_table_req_o  (stats_table_req),
      .stats_table_rsp_i  (stats_table_rsp),
      .irq_o              (irq_o)
  );

  // credit manager
  jtg_credit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .init_done_i      (init_done_q),
      .credit_tdata_i   (credit_tdata_i),
      .credit_tvalid_i  (credit_tvalid_i),
      .credit_tready_o  (credit_tready_o),
      .running_i        (running[0]),
      .credit_init_i    (credit_init),
      .starve_timeout_i (starve_timeout),
      .drain_time_i     (drain_time),
      .resync_i         (resync),
      .consume_valid_i  (consume_valid),
      .consume_channel_i(consume_channel),
      .offer_i          (offer),
      .port_idle_i      (port_idle),
      .credit_ok_o      (credit_ok),
      .credit_next_ok_o (credit_next_ok),
      .quiesce_o        (quiesce),
      .credit_count_o   (credit_count),
      .resync_phase_o   (resync_phase),
      .overflow_o       (credit_overflow),
      .overflow_error_o (credit_overflow_error),
      .starved_error_o  (credit_starved_error)
  );

  // a run stop waits for the last beat of every port
  assign ports_idle = &port_idle;

  // transmit and receive ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    desc_commit_t desc;
    desc_store_t desc_store;
    logic desc_valid;
    logic desc_ready;
    logic accept_valid;
    accept_info_t accept;
    logic [BeatCountBits-1:0] free_beats;
    logic builder_idle;
    tx_event_t builder_tx_event;
    tx_event_t sched_tx_event;
    tx_event_t tx_event;
    logic update_valid;
    stat_update_t update;
    logic stats_hold;
    bank_event_t checker_bank_event;

    jtg_sched #(
        .PORT          (p),
        .NUM_PORTS     (NUM_PORTS),
        .FLOWS_PER_PORT(FLOWS_PER_PORT)
    ) u_sched (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .time_i           (time_now),
        .events_i         (events),
        .init_done_i      (init_done_q),
        .ports_idle_i     (ports_idle),
        .desc_o           (desc),
        .desc_store_o     (desc_store),
        .desc_valid_o     (desc_valid),
        .desc_ready_i     (desc_ready),
        .accept_valid_i   (accept_valid),
        .accept_i         (accept),
        .free_beats_i     (free_beats),
        .run_cycle_o      (run_cycle[p]),
        .start_o          (run_start[p]),
        .running_o        (running[p]),
        .flushing_o       (flushing[p]),
        .apply_busy_o     (apply_busy[p]),
        .credit_ok_i      (credit_ok[p]),
        .credit_next_ok_i (credit_next_ok[p]),
        .quiesce_i        (quiesce[p]),
        .consume_valid_o  (consume_valid[p]),
        .consume_channel_o(consume_channel[p]),
        .offer_o          (offer[p]),
        .tx_event_o       (sched_tx_event),
        .table_req_i      (sched_table_req[p]),
        .table_rsp_o      (sched_table_rsp[p])
    );

    jtg_builder #(
        .PORT          (p),
        .FLOWS_PER_PORT(FLOWS_PER_PORT)
    ) u_builder (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .time_i        (time_now),
        .time_ahead_i  (time_ahead),
        .tx_corr_i     (tx_corr[p]),
        .start_i       (run_start[p]),
        .running_i     (running[p]),
        .desc_valid_i  (desc_valid),
        .desc_i        (desc),
        .desc_store_i  (desc_store),
        .desc_ready_o  (desc_ready),
        .tx_tdata_o    (tx_tdata_o[p]),
        .tx_tkeep_o    (tx_tkeep_o[p]),
        .tx_tlast_o    (tx_tlast_o[p]),
        .tx_tvalid_o   (tx_tvalid_o[p]),
        .tx_tready_i   (tx_tready_i[p]),
        .accept_valid_o(accept_valid),
        .accept_o      (accept),
        .free_beats_o  (free_beats),
        .idle_o        (builder_idle),
        .tx_event_o    (builder_tx_event)
    );

    // the builder's copy of the run cycle in step with the scheduler's
    `JTG_ASSERT_CLK(BuilderRunCycleInStep, u_builder.run_cycle == run_cycle[p], clk_i, rst_n)

    // the chosen cell waits in the builder, so its idle covers the scheduler
    assign port_idle[p] = builder_idle;

    // transmit events, the scheduler reports only drops
    logic unused_sched_event;

    assign unused_sched_event = ^{sched_tx_event.cell_valid, sched_tx_event.length, sched_tx_event.credit_overflow};

    always_comb begin
      tx_event = builder_tx_event;
      tx_event.dropped = sched_tx_event.dropped;
      tx_event.credit_overflow = credit_overflow[p];
    end

    jtg_verifier #(
        .PORT          (p),
        .NUM_PORTS     (NUM_PORTS),
        .FLOWS_PER_PORT(FLOWS_PER_PORT)
    ) u_verifier (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .time_i        (time_now),
        .step_history_i(step_history),
        .rx_corr_i     (rx_corr[p]),
        .init_done_i   (init_done_q),
        .rx_tdata_i    (rx_tdata_i[p]),
        .rx_tkeep_i    (rx_tkeep_i[p]),
        .rx_tlast_i    (rx_tlast_i[p]),
        .rx_tvalid_i   (rx_tvalid_i[p]),
        .rx_tready_o   (rx_tready_o[p]),
        .record_valid_o(record_valid[p]),
        .record_o      (record[p]),
        .rx_event_o    (rx_event[p])
    );

    // every record reaches its own checker and the slow path, which take
    // the own-bank and the misdelivered records respectively
    jtg_checker #(
        .PORT          (p),
        .NUM_PORTS     (NUM_PORTS),
        .FLOWS_PER_PORT(FLOWS_PER_PORT),
        .WINDOW        (WINDOW)
    ) u_checker (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .time_i        (time_now),
        .record_valid_i(record_valid[p]),
        .record_i      (record[p]),
        .slow_valid_i  (slow_valid[p]),
        .slow_record_i (slow_record[p]),
        .slow_release_o(slow_release[p]),
        .table_req_i   (checker_table_req[p]),
        .table_rsp_o   (checker_table_rsp[p]),
        .update_valid_o(update_valid),
        .update_o      (update),
        .update_hold_i (stats_hold),
        .bank_event_o  (checker_bank_event),
        .init_done_o   (checker_init_done[p])
    );

    // the bank's own drop and the slow path's drops of one cycle add up
    assign bank_event[p].overrun = checker_bank_event.overrun + slow_bank_event[p].overrun;
    assign bank_event[p].late_merge = checker_bank_event.late_merge || slow_bank_event[p].late_merge;

    jtg_stats #(
        .PORT          (p),
        .NUM_PORTS     (NUM_PORTS),
        .FLOWS_PER_PORT(FLOWS_PER_PORT)
    ) u_stats (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .time_i             (time_now),
        .events_i           (events),
        .update_valid_i     (update_valid),
        .update_i           (update),
        .update_hold_o      (stats_hold),
        .bank_event_i       (bank_event[p]),
        .tx_event_i         (tx_event),
        .rx_event_i         (rx_event[p]),
        .hist_base_i        (hist_base[p]),
        .hist_shift_i       (hist_shift[p]),
        .clear_i            (clear_stats),
        .clear_busy_o       (clear_busy[p]),
        .clear_refused_o    (clear_refused[p]),
        .clear_others_busy_i(|clear_busy),
        .snap_others_busy_i (|snap_copying),
        .snap_busy_o        (snap_busy[p]),
        .snap_copying_o     (snap_copying[p]),
        .snap_done_o        (snap_done[p]),
        .snap_refused_o     (snap_refused[p]),
        .table_req_i        (stats_table_req[p]),
        .table_rsp_o        (stats_table_rsp[p])
    );
  end

  jtg_slowpath #(
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_slowpath (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .time_i        (time_now),
      .record_valid_i(record_valid),
      .record_i      (record),
      .slow_valid_o  (slow_valid),
      .slow_record_o (slow_record),
      .slow_release_i(slow_release),
      .bank_event_o  (slow_bank_event)
  );

  // sticky error sources
  // Banks finish their copies at different times, so the snapshot is done
  // only at a done pulse that leaves no bank busy.
  logic snap_copy_done;
  logic [NUM_PORTS-1:0] overrun;
  logic [NUM_PORTS-1:0] late_merge;
  logic [NUM_PORTS-1:0] header_error;
  logic [NUM_PORTS-1:0] framing_error;
  logic [NUM_PORTS-1:0] crc_error;
  logic [NUM_PORTS-1:0] stale;

  assign snap_copy_done = |snap_done && !(|snap_busy);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      overrun[p]       = (bank_event[p].overrun != '0);
      late_merge[p]    = bank_event[p].late_merge;
      header_error[p]  = rx_event[p].header_error;
      framing_error[p] = rx_event[p].framing_error;
      crc_error[p]     = rx_event[p].crc_error;
      stale[p]         = rx_event[p].stale;
    end
  end

  always_comb begin
    error_set                    = '0;
    error_set[ErrCreditOverflow] = credit_overflow_error;
    error_set[ErrCreditStarved]  = credit_starved_error;
    error_set[ErrSlowOverrun]    = |overrun;
    error_set[ErrLateMerge]      = |late_merge;
    error_set[ErrSnapRefused]    = |snap_refused;
    error_set[ErrSnapDone]       = snap_copy_done;
    error_set[ErrTable]          = |clear_refused;
    error_set[ErrHeader]         = |header_error;
    error_set[ErrFraming]        = |framing_error;
    error_set[ErrCrc]            = |crc_error;
    error_set[ErrStale]          = |stale;
  end

  // invariants
  `JTG_ASSERT_STATIC(PortsInRange, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `JTG_ASSERT_STATIC(FlowsPowerOfTwo, FLOWS_PER_PORT == (1 << $clog2(FLOWS_PER_PORT)))
  `JTG_ASSERT_CLK(InitDoneSticky, init_done_q |=> init_done_q, clk_i, rst_n)
  `JTG_ASSERT_CLK(InitDoneFromSweepEnd, $rose(init_done_q)
                                        |-> time_now.cycle == cycle_t'(InitCycles), clk_i, rst_n)
  `JTG_ASSERT_CLK(BanksSweepTogether, init_done_q |-> &checker_init_done, clk_i, rst_n)
  `JTG_ASSERT_CLK(RunStateAgrees, (running == '0) || (running == '1), clk_i, rst_n)

endmodule
