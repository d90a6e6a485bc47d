`include "jtg_props.svh"

module jtg_slowpath_props
  import jtg_pkg::*;
  import jtg_checker_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    localparam int unsigned HeldBits = $clog2(SlowQueueDepth + 1)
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
    input rx_record_t                   stage_head    [NUM_PORTS],
    input order_cycle_t                 floor_next,
    input order_cycle_t                 watermark     [NUM_PORTS],
    input order_key_t                   candidate     [NUM_PORTS],
    input logic         [NUM_PORTS-1:0] move_drop,
    input logic         [NUM_PORTS-1:0] bank_full,
    input logic         [ HeldBits-1:0] outstanding   [NUM_PORTS]
);

  localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT);
  localparam int unsigned BankBits = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned InsideBits = 10;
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
  localparam int unsigned GapBits = $clog2(DeliveryAge + 3);
  localparam logic [GapBits-1:0] GapLimit = GapBits'(DeliveryAge + 1);
  localparam logic [GapBits-1:0] WinGapLimit = GapBits'(DeliveryAge + 2);
  localparam logic [GapBits-1:0] RecordGapLimit = GapBits'(RecordLatency + 1);

  // Bounds that make the properties inductive. A staged record's age plus
  // the staged records ahead of it stays within StageAgeLimit, and the staged
  // records plus the cycles without an arrival within DrainLimit.
  localparam int unsigned StageAgeLimit = RecordLatency + NUM_PORTS * StagePerPort;
  localparam int unsigned DrainLimit = StageRecords + RecordLatency;
  localparam order_cycle_t FloorLead = order_cycle_t'(RecordLatency - 1);
  localparam int unsigned SlotBits = $clog2(StagePerPort);
  localparam int unsigned CountBits = $clog2(StagePerPort + 1);
  localparam int unsigned StagedBits = $clog2(NUM_PORTS * StagePerPort + 1);

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [StagedBits-1:0] staged_t;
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

  // earliest arrival cycle of a record seen now
  order_cycle_t earliest;

  assign earliest = cycle_i - order_cycle_t'(since_q);

  `JTG_PROVE(SlowSinceKnown,
             time_known_q == (since_q != '0) && since_q <= SinceBits'(RecordLatency))
  `JTG_PROVE(SlowFloorFollows, floor_next == ((since_q == '0) ? cycle_i : cycle_i - FloorLead))

  // stage contents by slot, with the slot's place behind the head
  rx_record_t slot_record[NUM_PORTS][StagePerPort];
  logic slot_live[NUM_PORTS][StagePerPort];
  order_key_t slot_key[NUM_PORTS][StagePerPort];
  order_cycle_t slot_age[NUM_PORTS][StagePerPort];
  logic [SlotBits:0] slot_place[NUM_PORTS][StagePerPort];
  staged_t slot_ahead[NUM_PORTS][StagePerPort];
  logic [SlotBits-1:0] read_slot[NUM_PORTS];
  logic [SlotBits-1:0] write_slot[NUM_PORTS];
  logic [CountBits-1:0] stage_count[NUM_PORTS];
  staged_t staged_total;
  staged_t staged_for[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stage
    assign read_slot[port]   = jtg_slowpath.g_port[port].u_stage.read_pointer_q;
    assign write_slot[port]  = jtg_slowpath.g_port[port].u_stage.write_pointer_q;
    assign stage_count[port] = jtg_slowpath.g_port[port].u_stage.count_q;

    for (genvar slot = 0; slot < StagePerPort; slot++) begin : g_slot
      logic [SlotBits:0] offset;

      assign slot_record[port][slot] = jtg_slowpath.g_port[port].u_stage.storage_q[slot];
      assign offset = (SlotBits + 1)'(slot + StagePerPort) - (SlotBits + 1)'(read_slot[port]);
      assign slot_place[port][slot] =
          (offset >= (SlotBits + 1)'(StagePerPort)) ? offset - (SlotBits + 1)'(StagePerPort) : offset;
      assign slot_live[port][slot] = ((SlotBits + 1)'(slot_place[port][slot]) < (SlotBits + 1)'(stage_count[port]));
      assign slot_key[port][slot] = '{
              cycle: slot_record[port][slot].arrival_cycle[OrderCycleBits-1:0],
              port: port_t'(port)
          };
      assign slot_age[port][slot] = cycle_i - slot_key[port][slot].cycle;
    end
  end

  always_comb begin
    staged_total = '0;
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      staged_for[bank] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      staged_total = staged_total + staged_t'(stage_count[port]);
      for (int slot = 0; slot < StagePerPort; slot++) begin
        slot_ahead[port][slot] = staged_t'(slot_place[port][slot]);
        for (int other = 0; other < NUM_PORTS; other++) begin
          for (int other_slot = 0; other_slot < StagePerPort; other_slot++) begin
            if (other != port) begin
              slot_ahead[port][slot] = slot_ahead[port][slot] + staged_t'(slot_live[other][other_slot] &&
                  key_before(slot_key[other][other_slot], slot_key[port][slot]));
            end
          end
        end
        for (int bank = 0; bank < NUM_PORTS; bank++) begin
          staged_for[bank] = staged_for[bank] + staged_t'(slot_live[port][slot] &&
              (slot_record[port][slot].flow[FlowBits+:BankBits] == bank_t'(bank)));
        end
      end
    end
  end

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

  // cycles since the last move out of a stage
  gap_t win_gap_q;
  logic win_recent;
  order_key_t moved_key;
  order_cycle_t moved_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_gap_q <= WinGapLimit;
    end else begin
      win_gap_q <= gap_next(|win, win_gap_q, WinGapLimit);
    end
  end

  assign win_recent = (win_gap_q != WinGapLimit);
  assign moved_key = '{
          cycle: slow_record_o[0].arrival_cycle[OrderCycleBits-1:0],
          port: slow_record_o[0].arrival_port
      };
  assign moved_age = cycle_i - moved_key.cycle;

  // stage invariants
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_staged
    logic recent;
    order_cycle_t last_age;
    order_cycle_t watermark_age;
    order_cycle_t after_last;
    logic [SlotBits:0] write_offset;

    assign recent = (g_port[port].gap_q != RecordGapLimit);
    assign last_age = cycle_i - g_port[port].last_q;
    assign watermark_age = cycle_i - watermark[port];
    assign after_last = cycle_later(g_port[port].last_q + 1'b1, earliest);
    assign write_offset = (SlotBits + 1)'(read_slot[port]) + (SlotBits + 1)'(stage_count[port]);

    `JTG_PROVE(SlowRecordGap,
               (g_port[port].gap_q != '0) && (g_port[port].gap_q <= RecordGapLimit) &&
               (g_port[port].valid_q == (g_port[port].gap_q == gap_t'(1))))
    `JTG_PROVE(SlowLastRecordAge,
               !recent || ((order_cycle_t'(g_port[port].gap_q) <= order_cycle_t'(since_q)) &&
                           (order_cycle_t'(g_port[port].gap_q) <= last_age) &&
                           (last_age <= order_cycle_t'(g_port[port].gap_q) + order_cycle_t'(RecordLatency)) &&
                           ((since_q == SinceBits'(RecordLatency)) || (last_age <= order_cycle_t'(since_q)))))
    `JTG_PROVE(SlowWatermarkFollows, watermark[port] == (recent ? after_last : earliest))
    `JTG_PROVE(SlowStagePointers,
               (stage_count[port] <= CountBits'(StagePerPort)) &&
               ((SlotBits + 1)'(write_slot[port]) == ((write_offset >= (SlotBits + 1)'(StagePerPort)) ?
                    write_offset - (SlotBits + 1)'(StagePerPort) : write_offset)))
    `JTG_PROVE(SlowCandidateAfterMove, !win_recent || key_before(moved_key, candidate[port]))

    for (genvar slot = 0; slot < StagePerPort; slot++) begin : g_slot
      localparam int unsigned Previous = (slot + StagePerPort - 1) % StagePerPort;

      logic live;
      rx_record_t staged_record;
      int unsigned wait_rank;

      assign live = slot_live[port][slot];
      assign wait_rank = 32'(slot_age[port][slot]) + 32'(slot_ahead[port][slot]);
      assign staged_record = slot_record[port][slot];

      `JTG_PROVE(SlowStagedFromPort,
                 !live || ((32'(staged_record.arrival_port) == port) &&
                           (32'(staged_record.flow[FlowBits+:BankBits]) != port) &&
                           (32'(staged_record.flow[FlowBits+:BankBits]) < NUM_PORTS)))
      `JTG_PROVE(SlowStagedInOrder,
                 !(live && (slot_place[port][slot] != '0)) ||
                 (slot_age[port][slot] < slot_age[port][Previous]))
      `JTG_PROVE(SlowStagedBeforeWatermark, !live || (slot_age[port][slot] > watermark_age))
      `JTG_PROVE(SlowStagedWait, !live || (wait_rank <= StageAgeLimit))
      `JTG_PROVE(SlowStagedBeforeQuiet, !live || (slot_age[port][slot] > order_cycle_t'(quiet_q)))
    end
  end

  // move invariants
  logic [1:0] outcomes;
  order_cycle_t last_move_age;

  always_comb begin
    outcomes = '0;
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      outcomes = outcomes + 2'(slow_valid_o[bank]) + 2'(move_drop[bank]);
    end
  end

  assign last_move_age = cycle_i - last_move_q.cycle;

  // the last delivery is the last move, or precedes it
  logic last_move_first;
  logic last_move_near;

  always_comb begin
    if (moves != '0) begin
      last_move_first = key_before(last_move_q, moved_key);
    end else begin
      last_move_first = !key_before(moved_key, last_move_q);
    end
  end

  assign last_move_near = (32'(last_move_q.port) < NUM_PORTS) &&
      (32'(last_move_age) <= StageAgeLimit + 1 + 32'(moved_gap_q));

  `JTG_PROVE(SlowMoveGaps, (win_gap_q != '0) && (win_gap_q <= WinGapLimit))
  `JTG_PROVE(SlowDeliveryGap, (moved_gap_q != '0) && (moved_gap_q <= GapLimit))
  `JTG_PROVE(SlowOneOutcome, (outcomes <= 2'd1) && ((outcomes == 2'd1) == (win_gap_q == gap_t'(1))))
  `JTG_PROVE(SlowMovedRecord, !win_recent || (32'(moved_key.port) < NUM_PORTS))
  `JTG_PROVE(SlowMovedAge, !win_recent || (32'(moved_age) <= StageAgeLimit + 32'(win_gap_q)))
  `JTG_PROVE(SlowLastMove, !moved_recent || ((win_gap_q <= moved_gap_q + 1'b1) && last_move_first))
  `JTG_PROVE(SlowLastMoveAge, !moved_recent || last_move_near)

  // bank invariants
  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_held
    logic recent;
    logic key_first;
    order_cycle_t last_key_age;

    assign recent = (g_bank[bank].delivered_gap_q != GapLimit);
    assign last_key_age = cycle_i - g_bank[bank].last_key_q.cycle;
    assign key_first = !key_before(last_move_q, g_bank[bank].last_key_q);

    `JTG_PROVE(SlowDeliveredGap,
               (g_bank[bank].delivered_gap_q != '0) && (g_bank[bank].delivered_gap_q <= GapLimit))
    `JTG_PROVE(SlowMoveOutcome,
               !(slow_valid_o[bank] || move_drop[bank]) ||
               (slow_record_o[0].flow[FlowBits+:BankBits] == bank_t'(bank)))
    `JTG_PROVE(SlowLastBankMove,
               !recent || (moved_recent && (moved_gap_q <= g_bank[bank].delivered_gap_q) &&
                           (32'(g_bank[bank].last_key_q.port) < NUM_PORTS) &&
                           (32'(last_key_age) <= StageAgeLimit + 1 + 32'(g_bank[bank].delivered_gap_q)) &&
                           key_first))
    `JTG_PROVE(SlowHeldCount,
               (outstanding[bank] == g_bank[bank].held_q + HeldBits'(slow_valid_o[bank])) &&
               (g_bank[bank].held_q < HeldBits'(SlowQueueDepth + 1)) &&
               (outstanding[bank] <= HeldBits'(SlowQueueDepth)) &&
               (bank_full[bank] == (outstanding[bank] == HeldBits'(SlowQueueDepth))))
    `JTG_PROVE(SlowInsideCount,
               g_bank[bank].inside_q == inside_t'(staged_for[bank]) + inside_t'(slow_valid_o[bank]) +
               inside_t'(move_drop[bank]) + inside_t'(bank_event_o[bank].overrun))
    `JTG_PROVE(SlowOverrunRange,
               (32'(bank_event_o[bank].overrun) <= NUM_PORTS) &&
               ((bank_event_o[bank].overrun == '0) || (32'(quiet_q) <= DrainLimit + 1)))
  end

  // drain after the last arrival
  `JTG_PROVE(SlowStagedDrain,
             (staged_total == '0) || ((32'(staged_total) + 32'(quiet_q)) <= DrainLimit))
  `JTG_PROVE(SlowOutcomeDrain, (outcomes == '0) || (32'(quiet_q) <= DrainLimit))

  // the tracked record is staged and waited no longer than its age
  logic tracked_staged;
  order_cycle_t tracked_age;

  always_comb begin
    tracked_staged = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < StagePerPort; slot++) begin
        tracked_staged = tracked_staged || (slot_live[port][slot] && (tracked_port_q == BankBits'(port)) &&
            (slot_key[port][slot].cycle == tracked_cycle_q));
      end
    end
  end

  assign tracked_age = cycle_i - tracked_cycle_q;

  `JTG_PROVE(SlowTrackedStaged, !tracking_q || tracked_staged)
  `JTG_PROVE(SlowTrackedWait, !tracking_q || (order_cycle_t'(wait_q) < tracked_age))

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
    .stage_head    (stage_head),
    .floor_next    (floor_next_q),
    .watermark     (watermark_q),
    .candidate     (candidate),
    .move_drop     (move_drop_q),
    .bank_full     (bank_full_q),
    .outstanding   (outstanding_q)
);
