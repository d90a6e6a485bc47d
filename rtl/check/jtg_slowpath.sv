`include "jtg_assert.svh"

module jtg_slowpath
  import jtg_pkg::*;
  import jtg_checker_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  time_word_t  time_i,
    input  logic        record_valid_i[NUM_PORTS],
    input  rx_record_t  record_i      [NUM_PORTS],
    output logic        slow_valid_o  [NUM_PORTS],
    output rx_record_t  slow_record_o [NUM_PORTS],
    input  logic        slow_release_i[NUM_PORTS],
    output bank_event_t bank_event_o  [NUM_PORTS]
);

  localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT);
  localparam int unsigned BankBits = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned StageCountBits = $clog2(StagePerPort + 1);
  localparam int unsigned OutstandingBits = $clog2(SlowQueueDepth + 1);
  localparam logic [OutstandingBits-1:0] QueueLimit = OutstandingBits'(SlowQueueDepth);
  localparam order_cycle_t FloorLead = order_cycle_t'(RecordLatency - 1);

  typedef logic [BankBits-1:0] bank_t;

  // staging
  logic stage_arrival[NUM_PORTS];
  logic stage_push[NUM_PORTS];
  logic stage_drop[NUM_PORTS];
  logic stage_full[NUM_PORTS];
  logic stage_empty[NUM_PORTS];
  logic stage_pop[NUM_PORTS];
  rx_record_t stage_head[NUM_PORTS];
  logic [StageCountBits-1:0] unused_stage_count[NUM_PORTS];
  bank_t arrival_bank[NUM_PORTS];

  // arbiter
  order_cycle_t floor_next_q;
  order_cycle_t watermark_q[NUM_PORTS];
  order_key_t candidate[NUM_PORTS];
  logic [NUM_PORTS-1:0] pair_first[NUM_PORTS];
  logic [NUM_PORTS-1:0] first_of[NUM_PORTS];
  logic [NUM_PORTS-1:0] win;
  bank_t head_bank[NUM_PORTS];
  logic head_blocked[NUM_PORTS];
  rx_record_t winner_record;
  logic [NUM_PORTS-1:0] send;
  logic [NUM_PORTS-1:0] move_drop;

  // bank credits and overruns
  logic [OutstandingBits-1:0] outstanding_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] bank_full_q;
  logic [NUM_PORTS-1:0] slow_valid_q;
  logic [NUM_PORTS-1:0] move_drop_q;
  rx_record_t move_record_q;

  // the floor for the next cycle, registered from the cycle count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_next_q <= '0;
    end else begin
      floor_next_q <= time_i.cycle[OrderCycleBits-1:0] + 1'b1 - FloorLead;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign stage_arrival[port] = record_valid_i[port] && record_i[port].misdelivered;
    assign stage_push[port] = stage_arrival[port] && !stage_full[port];
    assign stage_drop[port] = stage_arrival[port] && stage_full[port];
    assign arrival_bank[port] = record_i[port].flow[FlowBits+:BankBits];

    jtg_fifo #(
        .DEPTH(StagePerPort),
        .WIDTH(RecordBits)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (stage_push[port]),
        .push_data_i(record_i[port]),
        .full_o     (stage_full[port]),
        .pop_i      (stage_pop[port]),
        .pop_data_o (stage_head[port]),
        .empty_o    (stage_empty[port]),
        .count_o    (unused_stage_count[port])
    );

    // Every later record of the port arrived after its last record and at
    // most RecordLatency cycles before it is seen.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watermark_q[port] <= '0;
      end else if (record_valid_i[port]) begin
        watermark_q[port] <=
            cycle_later(record_i[port].arrival_cycle[OrderCycleBits-1:0] + 1'b1, floor_next_q);
      end else begin
        watermark_q[port] <= cycle_later(watermark_q[port], floor_next_q);
      end
    end

    // An empty port stands in with its watermark, so a staged record moves
    // only when no port can still deliver an older one.
    assign candidate[port] = stage_empty[port] ?
        '{cycle: watermark_q[port], port: port_t'(port)} :
        '{cycle: stage_head[port].arrival_cycle[OrderCycleBits-1:0], port: port_t'(port)};

    assign head_bank[port] = stage_head[port].flow[FlowBits+:BankBits];
    assign head_blocked[port] = bank_full_q[head_bank[port]];
  end

  // pairwise order, one compare per pair
  for (genvar row = 0; row < NUM_PORTS; row++) begin : g_row
    for (genvar column = 0; column < NUM_PORTS; column++) begin : g_column
      if (row < column) begin : g_upper
        assign pair_first[row][column] = key_before(candidate[row], candidate[column]);
        assign first_of[row][column]   = pair_first[row][column];
      end else if (row > column) begin : g_lower
        assign pair_first[row][column] = 1'b0;
        assign first_of[row][column]   = !pair_first[column][row];
      end else begin : g_self
        assign pair_first[row][column] = 1'b0;
        assign first_of[row][column]   = 1'b1;
      end
    end
    assign win[row] = !stage_empty[row] && (&first_of[row]);
    assign stage_pop[row] = win[row];
  end

  // move
  always_comb begin
    winner_record = '0;
    send = '0;
    move_drop = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (win[port]) begin
        winner_record = winner_record | stage_head[port];
        if (head_blocked[port]) begin
          move_drop[head_bank[port]] = 1'b1;
        end else begin
          send[head_bank[port]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_valid_q <= '0;
      move_drop_q  <= '0;
    end else begin
      slow_valid_q <= send;
      move_drop_q  <= move_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|win) begin
      move_record_q <= winner_record;
    end
  end

  // per bank: credits for the bank queue, overrun events
  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_bank
    overrun_count_t drops;
    logic [OutstandingBits-1:0] count_kept;
    logic [OutstandingBits-1:0] count_sent;

    // Every drop of the cycle is reported as one count, so the port counter
    // sees each of them however long the overload lasts. A dropped move is
    // counted a cycle later, off the arbiter path.
    always_comb begin
      drops = overrun_count_t'(move_drop_q[bank]);
      for (int port = 0; port < NUM_PORTS; port++) begin
        drops = drops + overrun_count_t'(stage_drop[port] && (arrival_bank[port] == bank_t'(bank)));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_event_o[bank] <= '0;
      end else begin
        bank_event_o[bank].overrun <= drops;
        bank_event_o[bank].late_merge <= 1'b0;
      end
    end

    // both outcomes are ready before the arbiter decides
    assign count_kept = outstanding_q[bank] - OutstandingBits'(slow_release_i[bank]);
    assign count_sent = count_kept + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q[bank] <= '0;
        bank_full_q[bank]   <= 1'b0;
      end else if (send[bank]) begin
        outstanding_q[bank] <= count_sent;
        bank_full_q[bank]   <= (count_sent == QueueLimit);
      end else begin
        outstanding_q[bank] <= count_kept;
        bank_full_q[bank]   <= (count_kept == QueueLimit);
      end
    end

    assign slow_valid_o[bank]  = slow_valid_q[bank];
    assign slow_record_o[bank] = move_record_q;

    `JTG_ASSERT(OutstandingInRange, outstanding_q[bank] <= QueueLimit)
    `JTG_ASSERT(ReleaseOfOutstanding, slow_release_i[bank] |-> (outstanding_q[bank] != '0))
  end

  logic unused_time;
  assign unused_time = ^{time_i.epoch, time_i.now, time_i.cycle[CycleBits-1:OrderCycleBits]};

  `JTG_ASSERT_STATIC(FlowsPowerOfTwo, FLOWS_PER_PORT == (1 << FlowBits))
  `JTG_ASSERT_STATIC(PortsInRange, NUM_PORTS >= 2 && NUM_PORTS <= MaxPorts)
  `JTG_ASSERT_STATIC(DropsFitCount, NUM_PORTS + 1 < (1 << OverrunCountBits))
  `JTG_ASSERT_STATIC(RecordDelayWithinLatency, RecordDelay <= RecordLatency)

  // the order of the moves rests on the record timing of the ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    `JTG_ASSERT(RecordWithinLatency,
                record_valid_i[port] |->
                (time_i.cycle - record_i[port].arrival_cycle) <= cycle_t'(RecordLatency))
    `JTG_ASSERT(RecordsInOrder,
                record_valid_i[port] |-> !key_before(
                    '{cycle: record_i[port].arrival_cycle[OrderCycleBits-1:0], port: '0},
                    '{cycle: watermark_q[port], port: '0}
                ))
    `JTG_ASSERT(RecordFromPort, record_valid_i[port] |-> (32'(record_i[port].arrival_port) == port))
    `JTG_ASSERT(MisdeliveredElsewhere, stage_arrival[port] |-> (32'(arrival_bank[port]) != port))
  end

`ifndef SYNTHESIS
  // The order is checked on the whole arrival cycle, because two moves can
  // be any number of cycles apart and the order cycle wraps.
  cycle_t winner_cycle;
  port_t  winner_port;
  cycle_t last_cycle_q;
  port_t  last_port_q;
  cycle_t move_step;
  logic   move_after;
  logic   moved_q;

  always_comb begin
    winner_cycle = '0;
    winner_port  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (win[port]) begin
        winner_cycle = stage_head[port].arrival_cycle;
        winner_port  = port_t'(port);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q      <= 1'b0;
      last_cycle_q <= '0;
      last_port_q  <= '0;
    end else if (|win) begin
      moved_q      <= 1'b1;
      last_cycle_q <= winner_cycle;
      last_port_q  <= winner_port;
    end
  end

  assign move_step  = winner_cycle - last_cycle_q;
  assign move_after = (move_step == '0) ? (last_port_q < winner_port) : !move_step[CycleBits-1];
`endif

  `JTG_ASSERT(OneMovePerCycle, $onehot0(win))
  `JTG_ASSERT(MovesInOrder, (|win) && moved_q |-> move_after)

endmodule
