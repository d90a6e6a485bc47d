package jtg_stats_pkg;

  import jtg_pkg::*;

  // sub-banks by flow number, flow bits 1:0
  localparam int unsigned SubBanks = 4;
  localparam int unsigned SubBankBits = 2;

  // wide counters are added in two stages, the low word first
  localparam int unsigned LowBits = 32;
  localparam int unsigned CellHighBits = CellCountBits - LowBits;
  localparam int unsigned ByteHighBits = ByteCountBits - LowBits;
  localparam int unsigned SumHighBits = LatencySumBits - LowBits;
  localparam int unsigned LatencyHighBits = LatencyBits - LowBits;
  localparam int unsigned PortHighBits = PortCounterBits - LowBits;

  // snapshot timing
  localparam int unsigned SettleCycles = 512;
  localparam int unsigned BusyCountBits = $clog2(SnapshotSweepLimit) + 1;

  // reserved slots, the first cycle of each 16-cycle frame, with the table
  // read ahead of the sweep in every fourth frame
  localparam int unsigned FrameSlotBits = 4;
  localparam int unsigned FrameBits = FrameSlotBits + 2;

  // Displaced-update queue, 64 RAM rows and two head registers. Up to seven
  // updates still arrive after the hold to the checker bank is raised.
  localparam int unsigned DisplacedDepth = 64;
  localparam int unsigned DisplacedEntries = DisplacedDepth + 2;
  localparam int unsigned DisplacedHold = 58;
  localparam int unsigned DisplacedLate = 7;

  typedef logic [EventCountBits-1:0] event_count_t;
  typedef logic [HistCountBits-1:0] hist_count_t;
  typedef logic [HistBinBits-1:0] hist_bin_t;
  typedef logic [PortCounterBits-1:0] port_count_t;

  // A port counter's upper word takes the carry of its low word a cycle
  // later. Until then the carry is held beside it, and the value is
  // {high + carry, low}.
  typedef struct packed {
    logic                    carry;
    logic [PortHighBits-1:0] high;
    logic [LowBits-1:0]      low;
  } port_split_t;

  // fields finished in the first compute stage
  typedef struct packed {
    logic [LowBits-1:0] cells;
    logic [LowBits-1:0] bytes;
    event_count_t       lost;
    event_count_t       duplicated;
    event_count_t       reordered;
    event_count_t       beyond;
    event_count_t       misdelivered;
    event_count_t       bit_errors;
    latency_t           latency_min;
    latency_t           latency_max;
    logic [LowBits-1:0] latency_sum;
  } stats_low_t;

  // upper words, finished a stage later from the registered carries
  typedef struct packed {
    logic [CellHighBits-1:0] cells;
    logic [ByteHighBits-1:0] bytes;
    logic [SumHighBits-1:0]  latency_sum;
  } stats_high_t;

  typedef struct packed {
    logic cells;
    logic bytes;
    logic latency_sum;
  } stats_carry_t;

  typedef struct packed {
    stats_high_t high;
    stats_low_t  low;
  } flow_stats_t;

  // increments of one update
  typedef struct packed {
    cell_len_t               length;
    event_count_t            lost;
    logic                    duplicated;
    logic                    reordered;
    logic                    beyond;
    logic                    misdelivered;
    logic [BitErrorBits-1:0] bit_errors;
    logic                    latency_valid;
    latency_t                latency;
  } flow_delta_t;

  // the shared package names a field after the keyword cell, so port events
  // are read through these copies of their layout
  typedef struct packed {
    logic      sent;
    cell_len_t length;
    logic      dropped;
    logic      credit_overflow;
  } tx_flags_t;

  typedef struct packed {
    logic   received;
    logic   header_error;
    logic   framing_error;
    logic   crc_error;
    logic   stale;
    logic   misdelivered;
    cycle_t arrival_cycle;
  } rx_flags_t;

  typedef enum logic [1:0] {
    OpUpdate = 2'd0,
    OpClear  = 2'd1,
    OpInit   = 2'd2
  } flow_op_e;

  typedef enum logic [1:0] {
    SweepIdle = 2'd0,
    SweepWait = 2'd1,
    SweepRun  = 2'd2
  } sweep_state_e;

  typedef enum logic [1:0] {
    TableFlowLive = 2'd0,
    TableFlowSnap = 2'd1,
    TableDirect   = 2'd2,
    TableRefused  = 2'd3
  } table_kind_e;

  function automatic flow_stats_t flow_stats_init();
    flow_stats_t stats;
    stats = '0;
    stats.low.latency_min = '1;
    return stats;
  endfunction

  localparam flow_stats_t FlowStatsInit = flow_stats_init();

  function automatic event_count_t saturating_add(event_count_t count, event_count_t increment);
    logic [EventCountBits:0] total;
    total = {1'b0, count} + {1'b0, increment};
    return total[EventCountBits] ? '1 : total[EventCountBits-1:0];
  endfunction

  // table words of a flow entry
  function automatic logic [TableDataBits-1:0] flow_stats_words(flow_stats_t stats);
    logic [TableWords-1:0][AxilDataBits-1:0] words;
    words     = '0;
    words[0]  = stats.low.cells;
    words[1]  = AxilDataBits'(stats.high.cells);
    words[2]  = stats.low.bytes;
    words[3]  = AxilDataBits'(stats.high.bytes);
    words[4]  = stats.low.lost;
    words[5]  = stats.low.duplicated;
    words[6]  = stats.low.reordered;
    words[7]  = stats.low.beyond;
    words[8]  = stats.low.misdelivered;
    words[9]  = stats.low.bit_errors;
    words[10] = stats.low.latency_min[LowBits-1:0];
    words[11] = AxilDataBits'(stats.low.latency_min[LatencyBits-1:LowBits]);
    words[12] = stats.low.latency_max[LowBits-1:0];
    words[13] = AxilDataBits'(stats.low.latency_max[LatencyBits-1:LowBits]);
    words[14] = stats.low.latency_sum;
    words[15] = stats.high.latency_sum;
    return words;
  endfunction

endpackage
