module jtg_checker_harness
  import jtg_pkg::*;
  import jtg_checker_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned FLOWS_PER_PORT = 64,
    parameter int unsigned WINDOW = 64,
    localparam int unsigned ReadBits = SeqBits + MaxWindow
) (
    input  logic                                            clk_i,
    input  logic                                            reset_ni,
    output logic [              31:0]                       params_o,
    output logic [     CycleBits-1:0]                       cycle_o,
    output logic                                            init_done_o,
    // verifier records, one slice a port
    input  logic [     NUM_PORTS-1:0]                       record_valid_i,
    input  logic [     NUM_PORTS-1:0][      RecordBits-1:0] record_i,
    // receive flow table of one bank
    input  logic                                            table_valid_i,
    input  logic [      PortBits-1:0]                       table_bank_i,
    input  logic [               3:0]                       table_id_i,
    input  logic                                            table_write_i,
    input  logic [TableIndexBits-1:0]                       table_index_i,
    input  logic [       SeqBits-1:0]                       table_next_i,
    output logic                                            table_done_o,
    output logic                                            table_error_o,
    output logic [      ReadBits-1:0]                       table_data_o,
    // bank outputs
    output logic [     NUM_PORTS-1:0]                       update_valid_o,
    output logic [     NUM_PORTS-1:0][      UpdateBits-1:0] update_o,
    input  logic [     NUM_PORTS-1:0]                       update_hold_i,
    output logic [     NUM_PORTS-1:0][OverrunCountBits-1:0] slow_overrun_o,
    output logic [     NUM_PORTS-1:0][OverrunCountBits-1:0] own_overrun_o,
    output logic [     NUM_PORTS-1:0]                       late_merge_o
);

  logic rst_ni;
  logic started;
  cycle_t cycle_q;
  time_word_t time_word;
  logic record_valid[NUM_PORTS];
  rx_record_t record[NUM_PORTS];
  logic slow_valid[NUM_PORTS];
  rx_record_t slow_record[NUM_PORTS];
  logic slow_release[NUM_PORTS];
  bank_event_t slow_event[NUM_PORTS];
  bank_event_t bank_event[NUM_PORTS];
  table_req_t table_req[NUM_PORTS];
  table_rsp_t table_rsp[NUM_PORTS];
  logic [NUM_PORTS-1:0] init_done;

  // The simulator's random start state can show a high reset and a clock
  // edge at time zero, so the reset is held until the first edge.
  initial begin
    started = 1'b0;
  end

  always @(posedge clk_i) begin
    started <= 1'b1;
  end

  assign rst_ni = reset_ni && started;

  // cycle count from the reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign cycle_o   = cycle_q;
  assign params_o  = {8'(WINDOW), 16'(FLOWS_PER_PORT), 8'(NUM_PORTS)};
  assign time_word = '{epoch: '0, now: '0, cycle: cycle_q};

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign record_valid[port] = record_valid_i[port];
    assign record[port] = record_i[port];
  end

  jtg_slowpath #(
      .NUM_PORTS     (NUM_PORTS),
      .FLOWS_PER_PORT(FLOWS_PER_PORT)
  ) u_slowpath (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_word),
      .record_valid_i(record_valid),
      .record_i      (record),
      .slow_valid_o  (slow_valid),
      .slow_record_o (slow_record),
      .slow_release_i(slow_release),
      .bank_event_o  (slow_event)
  );

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_bank
    always_comb begin
      table_req[bank] = '0;
      table_req[bank].valid = table_valid_i && (table_bank_i == PortBits'(bank));
      table_req[bank].table_id = table_e'(table_id_i);
      table_req[bank].write = table_write_i;
      table_req[bank].index = table_index_i;
      table_req[bank].data[SeqBits-1:0] = table_next_i;
    end

    jtg_checker #(
        .PORT          (bank),
        .NUM_PORTS     (NUM_PORTS),
        .FLOWS_PER_PORT(FLOWS_PER_PORT),
        .WINDOW        (WINDOW)
    ) u_checker (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .time_i        (time_word),
        .record_valid_i(record_valid[bank]),
        .record_i      (record[bank]),
        .slow_valid_i  (slow_valid[bank]),
        .slow_record_i (slow_record[bank]),
        .slow_release_o(slow_release[bank]),
        .table_req_i   (table_req[bank]),
        .table_rsp_o   (table_rsp[bank]),
        .update_valid_o(update_valid_o[bank]),
        .update_o      (update_o[bank]),
        .update_hold_i (update_hold_i[bank]),
        .bank_event_o  (bank_event[bank]),
        .init_done_o   (init_done[bank])
    );

    assign slow_overrun_o[bank] = slow_event[bank].overrun;
    assign own_overrun_o[bank]  = bank_event[bank].overrun;
    assign late_merge_o[bank]   = bank_event[bank].late_merge;
  end

  // responses, one bank at a time
  always_comb begin
    table_done_o  = 1'b0;
    table_error_o = 1'b0;
    table_data_o  = '0;
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      table_done_o  = table_done_o | table_rsp[bank].done;
      table_error_o = table_error_o | (table_rsp[bank].done && table_rsp[bank].error);
      if (table_rsp[bank].done) begin
        table_data_o = table_data_o | table_rsp[bank].data[ReadBits-1:0];
      end
    end
  end

  assign init_done_o = &init_done;

  logic unused_events;
  always_comb begin
    unused_events = 1'b0;
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      unused_events = unused_events ^ slow_event[bank].late_merge;
    end
  end

endmodule
