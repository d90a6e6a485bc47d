`include "jtg_props.svh"

module jtg_slowpath_props
  import jtg_pkg::*;
  import jtg_checker_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input order_cycle_t                 cycle_i,
    input logic                         record_valid_i[NUM_PORTS],
    input rx_record_t                   record_i      [NUM_PORTS],
    input logic                         slow_valid_o  [NUM_PORTS],
    input rx_record_t                   slow_record_o [NUM_PORTS],
    input logic                         slow_release_i[NUM_PORTS],
    input bank_event_t                  bank_event_o  [NUM_PORTS],
    input logic                         stage_drop    [NUM_PORTS],
    input logic         [NUM_PORTS-1:0] win,
    input rx_record_t                   stage_head    [NUM_PORTS]
);

  localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT);
  localparam int unsigned BankBits = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned InsideBits = 10;
  localparam int unsigned HeldBits = $clog2(SlowQueueDepth + 1);
  localparam int unsigned WaitBits = 8;
  localparam int unsigned QuietBits = 10;

  // A record leaves its stage once no port can deliver an older one and
  // the records ahead of it have moved, one a cycle. A bank holds what the
  // other ports' stages can, the last two moves and the staging drops of one
  // cycle, since every drop is reported in the cycle after it or, for a
  // move, the cycle after that.
  localparam int unsigned StageRecords = (NUM_PORTS - 1) * StagePerPort;
  localparam int unsigned ReportDelay = 2;
  localparam int unsigned StageWait = RecordLatency + 2 + NUM_PORTS * StagePerPort;
  localparam int unsigned InsideLimit = StageRecords + 2 + (NUM_PORTS - 1);
  localparam int unsigned QuietCycles = RecordLatency + 2 + StageRecords + ReportDelay;

  // A record is delivered at most DeliveryAge cycles after its arrival cycle.
  // Two records further apart than that are in order whatever their low bits
  // say, so the order cycle is compared only between records this close.
  localparam int unsigned DeliveryAge = RecordLatency + StageWait + 1;
  localparam int unsigned GapBits = $clog2(DeliveryAge + 2);
  localparam logic [GapBits-1:0] GapLimit = GapBits'(DeliveryAge + 1);
  localparam logic [GapBits-1:0] RecordGapLimit = GapBits'(RecordLatency + 1);

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [InsideBits-1:0] inside_t;
  typedef logic [GapBits-1:0] gap_t;

  // cycles since an event, held at the limit once it is further back
  function automatic gap_t gap_next(logic event_now, gap_t gap, gap_t limit);
    if (event_now) begin
      return gap_t'(1);
    end
    return (gap == limit) ? limit : gap + 1'b1;
  endfunction

  `JTG_FORMAL_RESET
  `JTG_FREE_CHOICE(pick)

  // cycle count
  localparam int unsigned SinceBits = $clog2(RecordLatency + 1);

  logic time_known_q;
  order_cycle_t time_q;
  logic [SinceBits-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_known_q <= 1'b0;
      time_q <= '0;
      since_q <= '0;
    end else begin
      time_known_q <= 1'b1;
      time_q <= cycle_i;
      if (since_q != SinceBits'(RecordLatency)) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // the cycle count restarts with the reset, as the floor does
  `JTG_REQUIRE(SlowTimeCounts, cycle_i == (time_known_q ? time_q + 1'b1 : '0))

  // verifier rules, per port
  logic arrived[NUM_PORTS];
  logic any_arrival;

  always_comb begin
    any_arrival = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      any_arrival = any_arrival || record_valid_i[port];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic valid_q;
    gap_t gap_q;
    order_cycle_t last_q;
    order_cycle_t arrival;
    order_cycle_t age;
    order_cycle_t step;

    assign arrival = record_i[port].arrival_cycle[OrderCycleBits-1:0];
    assign age = cycle_i - arrival;
    assign step = arrival - last_q;
    assign arrived[port] = record_valid_i[port] && record_i[port].misdelivered;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        gap_q   <= RecordGapLimit;
        last_q  <= '0;
      end else begin
        valid_q <= record_valid_i[port];
        gap_q   <= gap_next(record_valid_i[port], gap_q, RecordGapLimit);
        if (record_valid_i[port]) begin
          last_q <= arrival;
        end
      end
    end

    `JTG_REQUIRE(SlowRecordSpacing, !(record_valid_i[port] && valid_q))
    `JTG_REQUIRE(SlowRecordPort,
                 !record_valid_i[port] || (32'(record_i[port].arrival_port) == port))
    `JTG_REQUIRE(SlowRecordAge, !record_valid_i[port] || (age <= order_cycle_t'(since_q)))
    // a record seen more than RecordLatency cycles after the last is later anyway
    `JTG_REQUIRE(SlowRecordOrder,
                 !(record_valid_i[port] && (gap_q != RecordGapLimit)) ||
                 ((step != '0) && !step[OrderCycleBits-1]))
    `JTG_REQUIRE(SlowRecordElsewhere,
                 !arrived[port] || (32'(record_i[port].flow[FlowBits+:BankBits]) != port))
  end

  // per bank: order, and every record delivered or reported
  logic [NUM_PORTS-1:0] bank_settled;
  order_key_t bank_key[NUM_PORTS];

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_bank
    logic [HeldBits-1:0] held_q;
    gap_t delivered_gap_q;
    order_key_t last_key_q;
    order_key_t key;
    order_cycle_t age;
    logic recent;

    assign bank_key[bank] = key;
    inside_t inside_q;
    inside_t arrivals;
    inside_t leaves;

    always_comb begin
      arrivals = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        arrivals = arrivals + inside_t'(arrived[port] && (record_i[port].flow[FlowBits+:BankBits] == bank_t'(bank)));
      end
    end

    assign key = '{
            cycle: slow_record_o[bank].arrival_cycle[OrderCycleBits-1:0],
            port: slow_record_o[bank].arrival_port
        };
    assign age = cycle_i - key.cycle;
    assign recent = (delivered_gap_q != GapLimit);
    assign leaves = inside_t'(slow_valid_o[bank]) + inside_t'(bank_event_o[bank].overrun);
    assign bank_settled[bank] = (inside_q == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q          <= '0;
        delivered_gap_q <= GapLimit;
        last_key_q      <= '0;
        inside_q        <= '0;
      end else begin
        held_q          <= held_q + HeldBits'(slow_valid_o[bank]) - HeldBits'(slow_release_i[bank]);
        inside_q        <= inside_q + arrivals - leaves;
        delivered_gap_q <= gap_next(slow_valid_o[bank], delivered_gap_q, GapLimit);
        if (slow_valid_o[bank]) begin
          last_key_q <= key;
        end
      end
    end

    // the bank frees only entries it holds
    `JTG_REQUIRE(SlowReleaseHeld, !slow_release_i[bank] || (held_q != '0))

    `JTG_PROVE(
        SlowRightBank,
        !slow_valid_o[bank] || (slow_record_o[bank].flow[FlowBits+:BankBits] == bank_t'(bank)))
    `JTG_PROVE(SlowDeliveredAge, !slow_valid_o[bank] || (age <= order_cycle_t'(DeliveryAge)))
    `JTG_PROVE(SlowBankInOrder, !(slow_valid_o[bank] && recent) || key_before(last_key_q, key))
    `JTG_PROVE(SlowNoExtraLeaves, leaves <= inside_q)
    `JTG_PROVE(SlowInsideBounded, inside_q <= inside_t'(InsideLimit))
  end

  // Moves leave in one order over all banks, which also orders the records
  // of one bank that came from different ports.
  gap_t moved_gap_q;
  logic moved_recent;
  logic move_after;
  order_key_t last_move_q;
  order_key_t move_key;
  logic [1:0] moves;

  always_comb begin
    moves = '0;
    move_key = '0;
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      moves = moves + 2'(slow_valid_o[bank]);
      if (slow_valid_o[bank]) begin
        move_key = bank_key[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_gap_q <= GapLimit;
      last_move_q <= '0;
    end else begin
      moved_gap_q <= gap_next(moves != '0, moved_gap_q, GapLimit);
      if (moves != '0) begin
        last_move_q <= move_key;
      end
    end
  end

  `JTG_PROVE(SlowOneMove, moves <= 2'd1)
  assign moved_recent = (moved_gap_q != GapLimit);
  assign move_after   = key_before(last_move_q, move_key);

  `JTG_PROVE(SlowMovesInOrder, !((moves != '0) && moved_recent) || move_after)

  // one record followed from its arrival until it leaves its stage
  logic tracking_q;
  logic [BankBits-1:0] tracked_port_q;
  order_cycle_t tracked_cycle_q;
  logic [WaitBits-1:0] wait_q;
  logic [NUM_PORTS-1:0] start;
  logic leaves_stage;
  logic [QuietBits-1:0] quiet_q;

  always_comb begin
    start = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      start[port] = arrived[port] && pick && !stage_drop[port];
    end
    leaves_stage = win[tracked_port_q] &&
        (stage_head[tracked_port_q].arrival_cycle[OrderCycleBits-1:0] == tracked_cycle_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q      <= 1'b0;
      tracked_port_q  <= '0;
      tracked_cycle_q <= '0;
      wait_q          <= '0;
      quiet_q         <= '0;
    end else begin
      if (tracking_q) begin
        tracking_q <= !leaves_stage;
        wait_q     <= wait_q + 1'b1;
      end else begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (start[port]) begin
            tracking_q      <= 1'b1;
            tracked_port_q  <= BankBits'(port);
            tracked_cycle_q <= record_i[port].arrival_cycle[OrderCycleBits-1:0];
            wait_q          <= '0;
          end
        end
      end
      if (any_arrival) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  `JTG_PROVE(SlowStageLeftInTime, !tracking_q || (wait_q < WaitBits'(StageWait)))
  `JTG_PROVE(SlowSettles, (quiet_q < QuietBits'(QuietCycles)) || (&bank_settled))

endmodule

bind jtg_slowpath jtg_slowpath_props #(
    .NUM_PORTS     (NUM_PORTS),
    .FLOWS_PER_PORT(FLOWS_PER_PORT)
) u_slowpath_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cycle_i       (time_i.cycle[OrderCycleBits-1:0]),
    .record_valid_i(record_valid_i),
    .record_i      (record_i),
    .slow_valid_o  (slow_valid_o),
    .slow_record_o (slow_record_o),
    .slow_release_i(slow_release_i),
    .bank_event_o  (bank_event_o),
    .stage_drop    (stage_drop),
    .win           (win),
    .stage_head    (stage_head)
);
