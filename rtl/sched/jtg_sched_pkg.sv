package jtg_sched_pkg;

  import jtg_pkg::*;

  // scanner lookahead: slot t is read in run cycle t - ScanLead
  localparam int unsigned ScanLead = 6;
  // at most five cells at the end of a cycle, one spare for the cell being placed
  localparam int unsigned HoldingEntries = 6;
  localparam int unsigned RangeSlots = FineSlots / FineRanges;
  localparam int unsigned RangeSlotBits = $clog2(RangeSlots);
  localparam int unsigned RangeBits = $clog2(FineRanges);
  localparam int unsigned BlockBits = CycleBits - RangeSlotBits;
  // An enable after the start is placed from run cycle 4 - StartDelayExtra on, and a cell due
  // PlacementThreshold later goes to a fine slot, so the scan starts with that slot.
  localparam cycle_t ScanFirstSlot = cycle_t'(4) + cycle_t'(PlacementThreshold) -
      cycle_t'(StartDelayExtra);
  // flush waits for the formation pipeline to drain
  localparam int unsigned FlushDrainCycles = 6;

  // initialization sweep over the flow and profile tables, and its counter width
  function automatic int unsigned sweep_cycles(int unsigned flows_per_port);
    return (flows_per_port > NumProfiles) ? flows_per_port : NumProfiles;
  endfunction

  function automatic int unsigned sweep_bits(int unsigned flows_per_port);
    return $clog2(sweep_cycles(flows_per_port) + 1);
  endfunction

  // items of the order stage: queue heads, holding entries and the cells being placed
  localparam int unsigned ItemWheel = 0;
  localparam int unsigned ItemLate = NumChannels;
  localparam int unsigned ItemHold = 2 * NumChannels;
  localparam int unsigned ItemPlaced = ItemHold + HoldingEntries;
  localparam int unsigned ItemForming = ItemPlaced + 1;
  localparam int unsigned ItemSuccessor = ItemPlaced + 2;
  localparam int unsigned ItemReplacement = ItemPlaced + 3;
  localparam int unsigned OrderItems = ItemPlaced + 4;

  // the cells the select stage sees: heads, entries, the cell placed now and the one in F1
  localparam int unsigned ViewWheel = 0;
  localparam int unsigned ViewLate = NumChannels;
  localparam int unsigned ViewHold = 2 * NumChannels;
  localparam int unsigned ViewPlaced = ViewHold + HoldingEntries;
  localparam int unsigned ViewForming = ViewPlaced + 1;
  localparam int unsigned ViewItems = ViewPlaced + 2;
  // holding entries and the cell placed now, as the holding unit sees them
  localparam int unsigned HoldItems = HoldingEntries + 1;

  // reads of the stale bits for the flags of the heads and entries
  localparam int unsigned StaleWheel = 0;
  localparam int unsigned StaleLate = NumChannels;
  localparam int unsigned StaleMerge = 2 * NumChannels;
  localparam int unsigned StaleSecond = 3 * NumChannels;
  localparam int unsigned StaleItem = StaleSecond + 1;
  localparam int unsigned StalePurge = StaleItem + HoldItems;
  localparam int unsigned StaleReads = StalePurge + 1;

  typedef logic [OrderItems-1:0] item_set_t;
  typedef logic [HoldItems-1:0] hold_set_t;

  typedef logic [BlockBits-1:0] block_t;

  // due step from a cell to its flow's next cell, at most 2^16 cycles
  localparam int unsigned DeltaBits = GapIntBits + 1;

  typedef logic [DeltaBits-1:0] delta_t;

  // gap sums with their carry
  localparam int unsigned GapSumBits = GapBits + 1;

  typedef logic [GapSumBits-1:0] gap_sum_t;

  // formation fields of a flow's linked cell, read in the commit cycle
  typedef struct packed {
    delta_t                   delta;
    logic [15:0]              half;
    logic [BeatCountBits-1:0] beats;
    logic                     paced;
    channel_t                 channel;
  } form_fields_t;

  // copies of the selection's flow register, one for each part of the fields array read: the
  // beats and paced bit, the deltas of each half of the flows, and the half and channel
  localparam int unsigned FieldReadBeats = 0;
  localparam int unsigned FieldReadDelta = 1;
  localparam int unsigned FieldReadHalf = 3;
  localparam int unsigned FieldReads = 4;
  // copies of the selection's queue bits that pick the popped head's next due
  localparam int unsigned PoppedPicks = 4;

  // cell fields the builder needs besides flow, channel and due
  typedef struct packed {
    tag_t      tag;
    cell_len_t length;
    seq_t      seq;
  } cell_info_t;

  // cells in a queue, More also while the refill of the second is pending
  typedef enum logic [1:0] {
    QueueEmpty = 2'd0,
    QueueOne   = 2'd1,
    QueueTwo   = 2'd2,
    QueueMore  = 2'd3
  } queue_size_e;

  typedef enum logic [2:0] {
    RunIdle   = 3'd0,
    RunPlace  = 3'd1,
    RunLive   = 3'd2,
    RunFlush  = 3'd3,
    RunFinish = 3'd4
  } run_state_e;

  // how the formation pipeline finds the ideal time of the cell it forms
  typedef enum logic [1:0] {
    FormNext   = 2'd0,
    FormDrop   = 2'd1,
    FormStart  = 2'd2,
    FormEnable = 2'd3
  } form_mode_e;

  // transmit flow table entry, software part
  typedef struct packed {
    logic                   enable;
    channel_t               channel;
    logic [ProfileBits-1:0] profile;
    tag_t                   tag;
    seq_t                   initial_seq;
    logic [17:0]            offset;
    logic [31:0]            seed;
  } flow_setup_t;

  // transmit flow table entry, profile and sequence state
  typedef struct packed {
    logic        ramp_restart;
    seq_t        next_seq;
    logic [15:0] burst_position;
    gap_t        ramp_gap;
    logic [31:0] xorshift;
  } flow_state_t;

  typedef struct packed {
    flow_setup_t setup;
    flow_state_t state;
  } flow_word_t;

  // ideal times of the linked cell and of the flow's next cell
  typedef struct packed {
    ideal_t current;
    ideal_t successor;
  } ideal_word_t;

  function automatic logic [31:0] seed_state(logic [31:0] seed);
    return (seed == '0) ? 32'd1 : seed;
  endfunction

  function automatic cell_len_t clamp_length(cell_len_t length);
    if (length < cell_len_t'(MinCellBytes)) return cell_len_t'(MinCellBytes);
    if (length > cell_len_t'(MaxCellBytes)) return cell_len_t'(MaxCellBytes);
    return {length[LenBits-1:2], 2'b00};
  endfunction

  function automatic logic [BeatCountBits-1:0] cell_beats(cell_len_t length);
    return BeatCountBits'(length[LenBits-1:5]) + BeatCountBits'(|length[4:0]);
  endfunction

  function automatic logic [31:0] xorshift_step(logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  // upper half of the state advanced once, as the formation arrays keep it
  localparam int unsigned HalfBits = 16;

  typedef logic [HalfBits-1:0] half_t;

  function automatic half_t next_half(logic [31:0] state);
    return half_t'(xorshift_step(state) >> HalfBits);
  endfunction

  // carry into the sign bit of a + b + carry
  // Synthesis maps an add to a ripple chain, so the carry is formed by a prefix network.
  function automatic logic top_carry(logic [CycleBits-2:0] a, logic [CycleBits-2:0] b, logic carry);
    logic [CycleBits-1:0] carry_generate;
    logic [CycleBits-1:0] carry_propagate;
    carry_generate  = {a & b, carry};
    carry_propagate = {a ^ b, 1'b0};
    for (int level = 0; level < $clog2(CycleBits); level++) begin
      carry_generate  = carry_generate | (carry_propagate & (carry_generate << (1 << level)));
      carry_propagate = carry_propagate & (carry_propagate << (1 << level));
    end
    return carry_generate[CycleBits-1];
  endfunction

  // Run cycles are compared by the sign of their modular difference, which is
  // exact for any two values less than 2^47 apart, across 2^47 and 2^48 too.
  function automatic logic cycle_lt(cycle_t a, cycle_t b);
    return a[CycleBits-1] ^ ~b[CycleBits-1] ^ top_carry(a[CycleBits-2:0], ~b[CycleBits-2:0], 1'b1);
  endfunction

  function automatic logic cycle_le(cycle_t a, cycle_t b);
    return !cycle_lt(b, a);
  endfunction

  // a + b against x from a 3:2 compressor, one carry chain for the order, none for equality
  function automatic logic sum_lt(cycle_t a, cycle_t b, cycle_t x);
    cycle_t inverse;
    cycle_t sum;
    cycle_t carry;
    inverse = ~x;
    sum = a ^ b ^ inverse;
    carry = ((a & b) | (a & inverse) | (b & inverse)) << 1;
    return sum[CycleBits-1] ^ carry[CycleBits-1] ^ top_carry(
        sum[CycleBits-2:0], carry[CycleBits-2:0], 1'b1
    );
  endfunction

  function automatic logic sum_eq(cycle_t a, cycle_t b, cycle_t x);
    cycle_t inverse;
    cycle_t sum;
    cycle_t carry;
    inverse = ~x;
    sum = a ^ b ^ inverse;
    carry = ((a & b) | (a & inverse) | (b & inverse)) << 1;
    return &(sum ^ carry);
  endfunction

  function automatic logic block_lt(block_t a, block_t b);
    block_t difference;
    difference = a - b;
    return difference[BlockBits-1];
  endfunction

endpackage
