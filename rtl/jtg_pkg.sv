package jtg_pkg;

  // block identity
  localparam logic [31:0] JtgId = 32'h4A54_4701;

  // build defaults
  localparam int unsigned DefaultNumPorts = 8;
  localparam int unsigned DefaultFlowsPerPort = 512;
  localparam int unsigned DefaultWindow = 64;

  // link and cell geometry
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned KeepBits = BeatBytes;
  localparam int unsigned MinCellBytes = 64;
  localparam int unsigned MaxCellBytes = 256;
  localparam int unsigned MaxBeats = MaxCellBytes / BeatBytes;
  localparam int unsigned LenBits = 9;
  localparam int unsigned BeatCountBits = 4;
  localparam int unsigned NumChannels = 8;
  localparam int unsigned ChannelBits = 3;
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned PortBits = 3;
  localparam int unsigned TagBits = 16;
  localparam int unsigned SeqBits = 32;
  localparam int unsigned EpochBits = 8;
  localparam int unsigned TimeBits = 64;
  localparam int unsigned TimeFracBits = 32;
  localparam int unsigned IncBits = 64;
  localparam int unsigned HeaderCheckBits = 16;
  localparam int unsigned CrcBits = 32;
  localparam int unsigned PrbsBits = 31;

  // header byte offsets
  localparam int unsigned HdrTagByte = 0;
  localparam int unsigned HdrLenByte = 2;
  localparam int unsigned HdrSeqByte = 4;
  localparam int unsigned HdrChannelByte = 8;
  localparam int unsigned HdrCheckedBytes = 21;
  localparam int unsigned HdrCheckByte = 21;
  localparam int unsigned HdrEpochByte = 23;
  localparam int unsigned HdrTimeByte = 24;

  // scheduler timing
  localparam int unsigned CycleBits = 48;
  localparam int unsigned GapIntBits = 16;
  localparam int unsigned FracBits = 24;
  localparam int unsigned GapBits = GapIntBits + FracBits;
  localparam int unsigned IdealBits = CycleBits + FracBits;
  localparam int unsigned ChoiceLead = 2;
  localparam int unsigned PlacementDelay = 2;
  localparam int unsigned PlacementThreshold = 8;
  localparam int unsigned FineSlots = 1024;
  localparam int unsigned FineSlotBits = 10;
  localparam int unsigned FineRanges = 4;
  localparam int unsigned CoarseSlots = 1024;
  localparam int unsigned CoarseSlotBits = 10;
  localparam int unsigned CoarseSlotCycles = 256;
  localparam int unsigned CoarseReach = CoarseSlots * CoarseSlotCycles;
  localparam int unsigned StartDelayExtra = 16;
  localparam int unsigned NumProfiles = 64;
  localparam int unsigned ProfileBits = 6;
  localparam int unsigned SlipBits = 32;

  // credit manager
  localparam int unsigned CreditBits = 12;
  localparam int unsigned CreditCountBits = 8;
  localparam int unsigned CreditReturnDelay = 2;
  localparam int unsigned StarveTimerBits = 24;
  localparam int unsigned DrainTimerBits = 16;

  // receive analysis
  localparam int unsigned LatencyBits = 40;
  localparam int unsigned LatencySumBits = 64;
  localparam int unsigned CellCountBits = 48;
  localparam int unsigned ByteCountBits = 48;
  localparam int unsigned EventCountBits = 32;
  localparam int unsigned BitErrorBits = 11;
  localparam int unsigned MaxWindow = 128;
  localparam int unsigned StepHistory = 3;
  localparam int unsigned StagePerPort = 8;
  localparam int unsigned SlowQueueDepth = 64;
  // a bank drops at most one staged record per other port, one move and one
  // own record in a cycle
  localparam int unsigned OverrunCountBits = 4;
  localparam int unsigned MergeDelay = 64;
  // cycles from a cell's arrival cycle to its record and port event
  localparam int unsigned RecordDelay = 6;
  localparam int unsigned HistBins = 64;
  localparam int unsigned HistBinBits = 6;
  localparam int unsigned HistCountBits = 32;
  localparam int unsigned HistShiftBits = 6;
  localparam int unsigned PortCounterBits = 64;
  localparam int unsigned NumPortCounters = 16;
  localparam int unsigned SnapshotSweepLimit = 4096;
  localparam int unsigned InitCycles = 1024;

  // register port
  localparam int unsigned AxilAddrBits = 16;
  localparam int unsigned AxilDataBits = 32;
  localparam int unsigned TableWords = 16;
  localparam int unsigned TableDataBits = TableWords * AxilDataBits;
  localparam int unsigned TableIndexBits = 16;

  typedef logic [CycleBits-1:0] cycle_t;
  typedef logic [TimeBits-1:0] time_t;
  typedef logic [EpochBits-1:0] epoch_t;
  typedef logic [IdealBits-1:0] ideal_t;
  typedef logic [GapBits-1:0] gap_t;
  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [ChannelBits-1:0] channel_t;
  typedef logic [PortBits-1:0] port_t;
  typedef logic [LenBits-1:0] cell_len_t;
  typedef logic [CreditBits-1:0] credit_t;
  typedef logic [LatencyBits-1:0] latency_t;

  // profile kinds
  typedef enum logic [2:0] {
    ProfileConstant = 3'd0,
    ProfileOnOff    = 3'd1,
    ProfileRamp     = 3'd2,
    ProfileRandom   = 3'd3,
    ProfilePaced    = 3'd4
  } profile_kind_e;

  typedef struct packed {
    profile_kind_e kind;
    cell_len_t     length;
    gap_t          gap_a;
    gap_t          gap_b;
    gap_t          step;
    logic [15:0]   burst;
  } profile_t;

  // time base word, one registered copy per cycle
  typedef struct packed {
    epoch_t epoch;
    time_t  now;
    cycle_t cycle;
  } time_word_t;

  typedef struct packed {
    logic start;
    logic stop;
    logic apply;
    logic snapshot;
  } time_events_t;

  // builder descriptor, in the commit cycle
  typedef struct packed {
    logic [15:0] flow;
    channel_t    channel;
    cycle_t      due;
  } desc_commit_t;

  // builder descriptor, from the cell store one cycle after the commit
  typedef struct packed {
    tag_t      tag;
    cell_len_t length;
    seq_t      seq;
  } desc_store_t;

  // builder to scheduler, one per accepted first beat
  typedef struct packed {
    logic [15:0] flow;
    cycle_t      slip;
  } accept_info_t;

  // credit sideband transfer
  typedef struct packed {
    logic [CreditCountBits-1:0] count;
    logic [1:0]                 reserved;
    port_t                      port;
    channel_t                   channel;
  } credit_return_t;

  // receive classification
  typedef enum logic [2:0] {
    ClassInOrder   = 3'd0,
    ClassReordered = 3'd1,
    ClassDuplicate = 3'd2,
    ClassBeyond    = 3'd3,
    ClassNone      = 3'd7
  } class_e;

  // verifier result for a cell with a good header and framing
  typedef struct packed {
    logic [15:0]      flow;
    seq_t             seq;
    cell_len_t        length;
    latency_t         latency;
    logic             latency_valid;
    logic             crc_ok;
    logic             stale;
    logic [BitErrorBits-1:0] bit_errors;
    port_t            arrival_port;
    cycle_t           arrival_cycle;
    logic             misdelivered;
  } rx_record_t;

  // checker to statistics
  typedef struct packed {
    logic [15:0]      flow;
    class_e           cls;
    logic [EventCountBits-1:0] lost;
    cell_len_t        length;
    latency_t         latency;
    logic             latency_valid;
    logic [BitErrorBits-1:0] bit_errors;
    logic             misdelivered;
    cycle_t           arrival_cycle;
  } stat_update_t;

  // transmit port events, registered the cycle after the defining cycle
  typedef struct packed {
    logic      cell_valid;
    cell_len_t length;
    logic      dropped;
    logic      credit_overflow;
  } tx_event_t;

  // receive port events, one per cell at its arrival port
  typedef struct packed {
    logic   cell_valid;
    logic   header_error;
    logic   framing_error;
    logic   crc_error;
    logic   stale;
    logic   misdelivered;
    cycle_t arrival_cycle;
  } rx_event_t;

  typedef logic [OverrunCountBits-1:0] overrun_count_t;

  // bank events outside the flow update
  typedef struct packed {
    overrun_count_t overrun;
    logic           late_merge;
  } bank_event_t;

  // port counter identifiers
  typedef enum logic [3:0] {
    PcTxCells      = 4'd0,
    PcTxBytes      = 4'd1,
    PcRxInOrder    = 4'd2,
    PcRxReordered  = 4'd3,
    PcRxDuplicate  = 4'd4,
    PcRxBeyond     = 4'd5,
    PcHeaderError  = 4'd6,
    PcFramingError = 4'd7,
    PcCrcError     = 4'd8,
    PcStaleEpoch   = 4'd9,
    PcOverrun      = 4'd10,
    PcLateMerge    = 4'd11,
    PcMisdelivered = 4'd12,
    PcCreditOverflow = 4'd13,
    PcTxDropped    = 4'd14,
    PcRxCells      = 4'd15
  } port_counter_e;

  // indirect tables
  typedef enum logic [3:0] {
    TableTxFlow     = 4'd1,
    TableProfile    = 4'd2,
    TableRxFlow     = 4'd3,
    TableStatsLive  = 4'd4,
    TableStatsSnap  = 4'd5,
    TableSlip       = 4'd6,
    TableHistSnap   = 4'd7,
    TablePortCnt    = 4'd8,
    TableHistLive   = 4'd9,
    TablePortSnap   = 4'd10
  } table_e;

  typedef struct packed {
    logic                       valid;
    table_e                     table_id;
    logic                       write;
    logic [TableIndexBits-1:0]  index;
    logic [TableDataBits-1:0]   data;
  } table_req_t;

  typedef struct packed {
    logic                       done;
    logic                       error;
    logic [TableDataBits-1:0]   data;
  } table_rsp_t;

  // sticky error bits
  typedef enum int unsigned {
    ErrCreditOverflow = 0,
    ErrCreditStarved  = 1,
    ErrSlowOverrun    = 2,
    ErrLateMerge      = 3,
    ErrSnapRefused    = 4,
    ErrSnapDone       = 5,
    ErrTable          = 6,
    ErrHeader         = 7,
    ErrFraming        = 8,
    ErrCrc            = 9,
    ErrStale          = 10
  } error_bit_e;
  localparam int unsigned NumErrors = 11;

  // resynchronize phases
  typedef enum logic [1:0] {
    ResyncIdle  = 2'd0,
    ResyncStop  = 2'd1,
    ResyncDrain = 2'd2,
    ResyncLoad  = 2'd3
  } resync_phase_e;

  // run cycle loaded by the start event
  function automatic cycle_t run_start_cycle(int unsigned flows);
    return cycle_t'(1) - cycle_t'(flows) - cycle_t'(StartDelayExtra);
  endfunction

endpackage
