`include "jtg_assert.svh"

module jtg_control
  import jtg_pkg::*;
  import jtg_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    parameter int unsigned WINDOW = DefaultWindow
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  reg_addr_t                           s_axil_awaddr_i,
    input  logic                                s_axil_awvalid_i,
    output logic                                s_axil_awready_o,
    input  reg_data_t                           s_axil_wdata_i,
    input  logic                                s_axil_wvalid_i,
    output logic                                s_axil_wready_o,
    output logic          [                1:0] s_axil_bresp_o,
    output logic                                s_axil_bvalid_o,
    input  logic                                s_axil_bready_i,
    input  reg_addr_t                           s_axil_araddr_i,
    input  logic                                s_axil_arvalid_i,
    output logic                                s_axil_arready_o,
    output reg_data_t                           s_axil_rdata_o,
    output logic          [                1:0] s_axil_rresp_o,
    output logic                                s_axil_rvalid_o,
    input  logic                                s_axil_rready_i,
    input  time_word_t                          time_i,
    input  cycle_t                              run_cycle_i,
    input  logic                                init_done_i,
    input  logic                                running_i,
    input  logic                                flushing_i,
    input  time_events_t                        armed_i,
    input  logic                                snap_busy_i,
    input  logic                                clear_busy_i,
    input  logic                                apply_busy_i,
    input  logic          [      NumErrors-1:0] error_set_i,
    input  credit_t                             credit_count_i     [NUM_PORTS][NumChannels],
    input  resync_phase_e                       resync_phase_i     [NUM_PORTS],
    output logic                                inc_commit_o,
    output logic          [        IncBits-1:0] inc_o,
    output logic                                step_o,
    output time_t                               step_value_o,
    output time_events_t                        arm_o,
    output time_t                               start_time_o,
    output time_t                               stop_time_o,
    output time_t                               apply_time_o,
    output time_t                               snapshot_time_o,
    output logic                                clear_stats_o,
    output time_t                               tx_corr_o          [NUM_PORTS],
    output time_t                               rx_corr_o          [NUM_PORTS],
    output latency_t                            hist_base_o        [NUM_PORTS],
    output logic          [  HistShiftBits-1:0] hist_shift_o       [NUM_PORTS],
    output logic          [ DrainTimerBits-1:0] drain_time_o       [NUM_PORTS],
    output logic          [      NUM_PORTS-1:0] resync_o,
    output credit_t                             credit_init_o      [NUM_PORTS][NumChannels],
    output logic          [StarveTimerBits-1:0] starve_timeout_o   [NUM_PORTS][NumChannels],
    output table_req_t                          sched_table_req_o  [NUM_PORTS],
    input  table_rsp_t                          sched_table_rsp_i  [NUM_PORTS],
    output table_req_t                          checker_table_req_o[NUM_PORTS],
    input  table_rsp_t                          checker_table_rsp_i[NUM_PORTS],
    output table_req_t                          stats_table_req_o  [NUM_PORTS],
    input  table_rsp_t                          stats_table_rsp_i  [NUM_PORTS],
    output logic                                irq_o
);

  localparam int unsigned HalfBits = TimeBits / 2;
  localparam int unsigned NumEvents = 4;
  localparam int unsigned EventStart = 0;
  localparam int unsigned EventStop = 1;
  localparam int unsigned EventApply = 2;
  localparam int unsigned EventSnapshot = 3;
  localparam int unsigned PortIndexBits = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam logic [PortBits:0] PortLimit = (PortBits + 1)'(NUM_PORTS);
  localparam reg_data_t ParamsWord = {8'(WINDOW), 16'(FLOWS_PER_PORT), 8'(NUM_PORTS)};

  typedef logic [HalfBits-1:0] half_t;

  // bus front end
  logic write;
  reg_word_addr_t write_addr;
  reg_data_t write_data;
  logic write_error;
  logic read;
  reg_word_addr_t read_addr;
  reg_data_t read_data;
  logic read_error;

  jtg_control_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .write_o         (write),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_error_i   (write_error),
      .read_o          (read),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data),
      .read_error_i    (read_error)
  );

  reg_decode_t write_decode;
  reg_decode_t read_decode;

  assign write_decode = reg_decode(write_addr, PortLimit);
  assign read_decode  = reg_decode(read_addr, PortLimit);

  // the decode has already refused ports at or above NUM_PORTS
  logic [PortIndexBits-1:0] write_port;
  logic [PortIndexBits-1:0] read_port;

  assign write_port  = PortIndexBits'(write_decode.port);
  assign read_port   = PortIndexBits'(read_decode.port);
  assign write_error = (write_decode.sel == SelNone);
  assign read_error  = (read_decode.sel == SelNone);

  // global registers
  time_t event_time_q[NumEvents];
  half_t time_high_q;
  epoch_t epoch_q;
  logic [RunCycleHiBits-1:0] run_cycle_high_q;
  reg_data_t inc_frac_q;
  reg_data_t inc_int_q;
  time_t step_q;
  logic [NumErrors-1:0] err_q;
  logic [NumErrors-1:0] err_mask_q;
  logic [NumErrors-1:0] err_clear;
  logic [NumErrors-1:0] err_set;
  logic irq_q;
  logic [TableIndexBits-1:0] table_index_q;
  reg_data_t table_data_q[TableWords];
  time_t time_last_q;
  epoch_t epoch_last_q;
  cycle_t run_cycle_last_q;

  // command pulses, asserted in the cycle that BVALID rises
  logic inc_commit_q;
  logic step_pulse_q;
  time_events_t arm_q;
  logic clear_stats_q;
  logic [NUM_PORTS-1:0] resync_q;

  // per-port registers
  time_t tx_corr_q[NUM_PORTS];
  time_t rx_corr_q[NUM_PORTS];
  latency_t hist_base_q[NUM_PORTS];
  logic [HistShiftBits-1:0] hist_shift_q[NUM_PORTS];
  logic [DrainTimerBits-1:0] drain_time_q[NUM_PORTS];
  credit_t credit_init_q[NUM_PORTS][NumChannels];
  logic [StarveTimerBits-1:0] starve_timeout_q[NUM_PORTS][NumChannels];

  // table path
  logic table_command;
  reg_data_t table_command_word;
  logic table_busy;
  logic table_error_set;
  logic table_read_valid;
  logic [TableDataBits-1:0] table_read_data;
  logic [TableDataBits-1:0] table_data_flat;

  for (genvar word = 0; word < TableWords; word++) begin : g_table_data
    assign table_data_flat[word*AxilDataBits+:AxilDataBits] = table_data_q[word];
  end

  assign table_command = write && (write_decode.sel == SelTableCmd);

  jtg_control_table #(
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .command_i     (table_command),
      .command_word_i(write_data),
      .index_i       (table_index_q),
      .data_i        (table_data_flat),
      .command_word_o(table_command_word),
      .busy_o        (table_busy),
      .error_set_o   (table_error_set),
      .read_valid_o  (table_read_valid),
      .read_data_o   (table_read_data),
      .sched_req_o   (sched_table_req_o),
      .sched_rsp_i   (sched_table_rsp_i),
      .checker_req_o (checker_table_req_o),
      .checker_rsp_i (checker_table_rsp_i),
      .stats_req_o   (stats_table_req_o),
      .stats_rsp_i   (stats_table_rsp_i)
  );

  // errors and interrupt
  always_comb begin
    err_set = error_set_i;
    err_set[ErrTable] = error_set_i[ErrTable] || table_error_set;
    err_clear = '0;
    if (write && write_decode.sel == SelErr) begin
      err_clear = write_data[NumErrors-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      irq_q <= 1'b0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_set;
      irq_q <= |(err_q & err_mask_q);
    end
  end

  assign irq_o = irq_q;

  // time and run cycle of the cycle that accepted a read
  logic unused_cycle;

  assign unused_cycle = ^time_i.cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_last_q      <= '0;
      epoch_last_q     <= '0;
      run_cycle_last_q <= '0;
    end else begin
      time_last_q      <= time_i.now;
      epoch_last_q     <= time_i.epoch;
      run_cycle_last_q <= run_cycle_i;
    end
  end

  // global register writes and read latches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumEvents; i++) begin
        event_time_q[i] <= '0;
      end
      time_high_q      <= '0;
      epoch_q          <= '0;
      run_cycle_high_q <= '0;
      inc_frac_q       <= IncReset[AxilDataBits-1:0];
      inc_int_q        <= IncReset[IncBits-1:AxilDataBits];
      step_q           <= '0;
      err_mask_q       <= '0;
      table_index_q    <= '0;
      for (int i = 0; i < TableWords; i++) begin
        table_data_q[i] <= '0;
      end
      inc_commit_q  <= 1'b0;
      step_pulse_q  <= 1'b0;
      arm_q         <= '0;
      clear_stats_q <= 1'b0;
    end else begin
      inc_commit_q  <= 1'b0;
      step_pulse_q  <= 1'b0;
      arm_q         <= '0;
      clear_stats_q <= 1'b0;

      if (write) begin
        case (write_decode.sel)
          SelControl: begin
            arm_q.start    <= write_data[ControlArmStart];
            arm_q.stop     <= write_data[ControlArmStop];
            arm_q.apply    <= write_data[ControlArmApply];
            arm_q.snapshot <= write_data[ControlArmSnapshot];
            clear_stats_q  <= write_data[ControlClearStats];
            step_pulse_q   <= write_data[ControlApplyStep];
          end
          SelStartTimeLo: event_time_q[EventStart][HalfBits-1:0] <= write_data;
          SelStartTimeHi: event_time_q[EventStart][TimeBits-1:HalfBits] <= write_data;
          SelStopTimeLo: event_time_q[EventStop][HalfBits-1:0] <= write_data;
          SelStopTimeHi: event_time_q[EventStop][TimeBits-1:HalfBits] <= write_data;
          SelApplyTimeLo: event_time_q[EventApply][HalfBits-1:0] <= write_data;
          SelApplyTimeHi: event_time_q[EventApply][TimeBits-1:HalfBits] <= write_data;
          SelSnapTimeLo: event_time_q[EventSnapshot][HalfBits-1:0] <= write_data;
          SelSnapTimeHi: event_time_q[EventSnapshot][TimeBits-1:HalfBits] <= write_data;
          SelIncFrac: inc_frac_q <= write_data;
          SelIncInt: begin
            inc_int_q    <= write_data;
            inc_commit_q <= 1'b1;
          end
          SelStepLo: step_q[HalfBits-1:0] <= write_data;
          SelStepHi: step_q[TimeBits-1:HalfBits] <= write_data;
          SelErrMask: err_mask_q <= write_data[NumErrors-1:0];
          SelTableIndex: table_index_q <= write_data[TableIndexBits-1:0];
          SelTableData: table_data_q[write_decode.word] <= write_data;
          default: ;
        endcase
      end

      // a read result lands after any data word written in the same cycle
      if (table_read_valid) begin
        for (int i = 0; i < TableWords; i++) begin
          table_data_q[i] <= table_read_data[i*AxilDataBits+:AxilDataBits];
        end
      end

      if (read && read_decode.sel == SelTimeLo) begin
        time_high_q <= time_last_q[TimeBits-1:HalfBits];
        epoch_q     <= epoch_last_q;
      end
      if (read && read_decode.sel == SelRunCycleLo) begin
        run_cycle_high_q <= run_cycle_last_q[CycleBits-1:AxilDataBits];
      end
    end
  end

  // per-port register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        tx_corr_q[p]    <= '0;
        rx_corr_q[p]    <= '0;
        hist_base_q[p]  <= '0;
        hist_shift_q[p] <= '0;
        drain_time_q[p] <= '0;
        for (int ch = 0; ch < NumChannels; ch++) begin
          credit_init_q[p][ch]    <= '0;
          starve_timeout_q[p][ch] <= '0;
        end
      end
      resync_q <= '0;
    end else begin
      resync_q <= '0;
      if (write) begin
        case (write_decode.sel)
          SelTxCorrLo: tx_corr_q[write_port][HalfBits-1:0] <= write_data;
          SelTxCorrHi: tx_corr_q[write_port][TimeBits-1:HalfBits] <= write_data;
          SelRxCorrLo: rx_corr_q[write_port][HalfBits-1:0] <= write_data;
          SelRxCorrHi: rx_corr_q[write_port][TimeBits-1:HalfBits] <= write_data;
          SelHistBaseLo: hist_base_q[write_port][AxilDataBits-1:0] <= write_data;
          SelHistBaseHi: begin
            hist_base_q[write_port][LatencyBits-1:AxilDataBits] <= write_data[HistBaseHiBits-1:0];
          end
          SelHistShift: hist_shift_q[write_port] <= write_data[HistShiftBits-1:0];
          SelDrainTime: drain_time_q[write_port] <= write_data[DrainTimerBits-1:0];
          SelResync: resync_q[write_port] <= write_data[0];
          SelCreditInit: begin
            credit_init_q[write_port][write_decode.channel] <= write_data[CreditBits-1:0];
          end
          SelStarveTimeout: begin
            starve_timeout_q[write_port][write_decode.channel] <= write_data[StarveTimerBits-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // read mux
  // STATUS is registered so that a read returns the state of the cycle in
  // which it was accepted, as TIME_LO does.
  logic [StatusApplyBusy:0] status_q;
  logic [StatusApplyBusy:0] status_d;

  always_comb begin
    status_d = '0;
    status_d[StatusInitDone] = init_done_i;
    status_d[StatusRunning] = running_i;
    status_d[StatusFlushing] = flushing_i;
    status_d[StatusStartArmed] = armed_i.start;
    status_d[StatusStopArmed] = armed_i.stop;
    status_d[StatusApplyArmed] = armed_i.apply;
    status_d[StatusSnapArmed] = armed_i.snapshot;
    status_d[StatusSnapBusy] = snap_busy_i;
    status_d[StatusClearBusy] = clear_busy_i;
    status_d[StatusTableBusy] = table_busy;
    status_d[StatusApplyBusy] = apply_busy_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  always_comb begin
    read_data = '0;
    case (read_decode.sel)
      SelId: read_data = JtgId;
      SelParams: read_data = ParamsWord;
      SelStatus: read_data = AxilDataBits'(status_q);
      SelStartTimeLo: read_data = event_time_q[EventStart][HalfBits-1:0];
      SelStartTimeHi: read_data = event_time_q[EventStart][TimeBits-1:HalfBits];
      SelStopTimeLo: read_data = event_time_q[EventStop][HalfBits-1:0];
      SelStopTimeHi: read_data = event_time_q[EventStop][TimeBits-1:HalfBits];
      SelApplyTimeLo: read_data = event_time_q[EventApply][HalfBits-1:0];
      SelApplyTimeHi: read_data = event_time_q[EventApply][TimeBits-1:HalfBits];
      SelSnapTimeLo: read_data = event_time_q[EventSnapshot][HalfBits-1:0];
      SelSnapTimeHi: read_data = event_time_q[EventSnapshot][TimeBits-1:HalfBits];
      SelTimeLo: read_data = time_last_q[HalfBits-1:0];
      SelTimeHi: read_data = time_high_q;
      SelEpoch: read_data = AxilDataBits'(epoch_q);
      SelRunCycleLo: read_data = run_cycle_last_q[AxilDataBits-1:0];
      SelRunCycleHi: read_data = AxilDataBits'(run_cycle_high_q);
      SelIncFrac: read_data = inc_frac_q;
      SelIncInt: read_data = inc_int_q;
      SelStepLo: read_data = step_q[HalfBits-1:0];
      SelStepHi: read_data = step_q[TimeBits-1:HalfBits];
      SelErr: read_data = AxilDataBits'(err_q);
      SelErrMask: read_data = AxilDataBits'(err_mask_q);
      SelIrqStatus: read_data = AxilDataBits'(err_q & err_mask_q);
      SelTableCmd: read_data = table_command_word;
      SelTableIndex: read_data = AxilDataBits'(table_index_q);
      SelTableData: read_data = table_data_q[read_decode.word];
      SelTxCorrLo: read_data = tx_corr_q[read_port][HalfBits-1:0];
      SelTxCorrHi: read_data = tx_corr_q[read_port][TimeBits-1:HalfBits];
      SelRxCorrLo: read_data = rx_corr_q[read_port][HalfBits-1:0];
      SelRxCorrHi: read_data = rx_corr_q[read_port][TimeBits-1:HalfBits];
      SelHistBaseLo: read_data = hist_base_q[read_port][AxilDataBits-1:0];
      SelHistBaseHi: read_data = AxilDataBits'(hist_base_q[read_port][LatencyBits-1:AxilDataBits]);
      SelHistShift: read_data = AxilDataBits'(hist_shift_q[read_port]);
      SelDrainTime: read_data = AxilDataBits'(drain_time_q[read_port]);
      SelResync: read_data = AxilDataBits'(resync_phase_i[read_port]);
      SelCreditInit: read_data = AxilDataBits'(credit_init_q[read_port][read_decode.channel]);
      SelCreditCount: read_data = AxilDataBits'(credit_count_i[read_port][read_decode.channel]);
      SelStarveTimeout: begin
        read_data = AxilDataBits'(starve_timeout_q[read_port][read_decode.channel]);
      end
      default: read_data = '0;
    endcase
  end

  // unit outputs
  assign inc_commit_o     = inc_commit_q;
  assign inc_o            = {inc_int_q, inc_frac_q};
  assign step_o           = step_pulse_q;
  assign step_value_o     = step_q;
  assign arm_o            = arm_q;
  assign start_time_o     = event_time_q[EventStart];
  assign stop_time_o      = event_time_q[EventStop];
  assign apply_time_o     = event_time_q[EventApply];
  assign snapshot_time_o  = event_time_q[EventSnapshot];
  assign clear_stats_o    = clear_stats_q;
  assign resync_o         = resync_q;
  assign tx_corr_o        = tx_corr_q;
  assign rx_corr_o        = rx_corr_q;
  assign hist_base_o      = hist_base_q;
  assign hist_shift_o     = hist_shift_q;
  assign drain_time_o     = drain_time_q;
  assign credit_init_o    = credit_init_q;
  assign starve_timeout_o = starve_timeout_q;

  // invariants
  `JTG_ASSERT_STATIC(PortsInRange, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `JTG_ASSERT_STATIC(WindowFits, WINDOW <= MaxWindow)
  `JTG_ASSERT(IrqFollowsErr, irq_o == $past(|(err_q & err_mask_q)))
  `JTG_ASSERT(TableCommandOnlyOnWrite, table_command |-> write)
  `JTG_ASSERT_KNOWN(PulsesKnown, {inc_commit_q, step_pulse_q, arm_q, clear_stats_q, resync_q, irq_q
                    })

endmodule
