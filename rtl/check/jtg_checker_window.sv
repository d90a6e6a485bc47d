module jtg_checker_window
  import jtg_pkg::*;
#(
    parameter int unsigned WINDOW = DefaultWindow
) (
    input  logic                forward_i,
    input  seq_t                result_next_i,
    input  logic   [WINDOW-1:0] result_bitmap_i,
    input  seq_t                read_next_i,
    input  logic   [WINDOW-1:0] read_bitmap_i,
    input  seq_t                next_i,
    input  logic   [WINDOW-1:0] bitmap_i,
    input  seq_t                seq_i,
    output class_e              class_o,
    output seq_t                next_o,
    output logic   [WINDOW-1:0] bitmap_o
);

  localparam int unsigned IndexBits = $clog2(WINDOW);
  localparam int unsigned LowBits = IndexBits + 1;
  localparam int unsigned HighBits = SeqBits - LowBits;
  localparam int unsigned Sources = 2;
  localparam int unsigned SourceResult = 0;
  localparam int unsigned SourceRead = 1;
  localparam int unsigned OrderBits = SeqBits - 1;
  localparam int unsigned ChunkBits = 8;
  localparam int unsigned Chunks = (OrderBits + ChunkBits - 1) / ChunkBits;

  typedef logic [HighBits-1:0] high_t;

  typedef struct packed {
    logic                 in_order;
    logic                 in_window;
    logic                 far_ahead;
    logic                 seen;
    logic [IndexBits:0]   shift;
    logic [IndexBits-1:0] bit_index;
  } decision_t;

  seq_t source_next[Sources];
  logic [WINDOW-1:0] source_bitmap[Sources];
  decision_t decision[Sources];
  decision_t chosen;

  high_t seq_high;
  high_t seq_high_up;
  high_t seq_high_down;
  logic [WINDOW-1:0] staged;
  logic [WINDOW-1:0] shifted;
  logic [WINDOW-1:0] marked;

  assign source_next[SourceResult] = result_next_i;
  assign source_bitmap[SourceResult] = result_bitmap_i;
  assign source_next[SourceRead] = read_next_i;
  assign source_bitmap[SourceRead] = read_bitmap_i;

  // the sequence's neighbours come straight from its register
  assign seq_high = seq_i[SeqBits-1:LowBits];
  assign seq_high_up = seq_high + 1'b1;
  assign seq_high_down = seq_high - 1'b1;

  // The class is decided for the forwarded and the stored state side by side
  // and picked afterwards, which keeps the forwarding multiplexer off the
  // sequence compare. The wide data still goes through the picked state.
  for (genvar source = 0; source < Sources; source++) begin : g_source
    logic [LowBits:0] low_difference;
    logic borrow;
    logic [IndexBits-1:0] bit_index;
    high_t next_high;

    assign low_difference = {1'b0, seq_i[LowBits-1:0]} - {1'b0, source_next[source][LowBits-1:0]};
    assign borrow = low_difference[LowBits];
    assign next_high = source_next[source][SeqBits-1:LowBits];

    // Bits 30:0 are compared in bytes whose results are then merged, which
    // is much shallower than one borrow chain.
    logic [Chunks-1:0] chunk_below;
    logic [Chunks-1:0] chunk_equal;
    logic below;

    for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_chunk
      localparam int unsigned Low = chunk * ChunkBits;
      localparam int unsigned Width = (OrderBits - Low < ChunkBits) ? OrderBits - Low : ChunkBits;

      assign chunk_below[chunk] = seq_i[Low+:Width] < source_next[source][Low+:Width];
      assign chunk_equal[chunk] = seq_i[Low+:Width] == source_next[source][Low+:Width];
    end

    always_comb begin
      below = 1'b0;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        below = chunk_below[chunk] || (chunk_equal[chunk] && below);
      end
    end

    assign decision[source].in_order = !(seq_i[SeqBits-1] ^ source_next[source][SeqBits-1] ^ below);
    assign decision[source].in_window = low_difference[IndexBits] &&
        (borrow ? (seq_high == next_high) : (seq_high_up == next_high));
    assign decision[source].far_ahead = borrow ? (seq_high_down != next_high) :
        (seq_high != next_high);
    assign decision[source].shift = low_difference[IndexBits:0];

    // reordered: bit -distance - 1 is the one's complement of the distance
    assign bit_index = ~low_difference[IndexBits-1:0];
    assign decision[source].bit_index = bit_index;
    assign decision[source].seen = source_bitmap[source][bit_index];
  end

  assign chosen = forward_i ? decision[SourceResult] : decision[SourceRead];

  // in order: shift up by distance + 1 and set bit 0
  // The stages take the distance from its low bit up, in the order the
  // subtraction delivers them, so its last bit meets the last stage alone.
  always_comb begin
    staged = {bitmap_i[WINDOW-2:0], 1'b0};
    for (int stage = 0; stage <= IndexBits; stage++) begin
      if (chosen.shift[stage]) begin
        staged = staged << (1 << stage);
      end
    end
  end

  assign shifted = chosen.far_ahead ? WINDOW'(1) : (staged | WINDOW'(1));
  assign marked  = bitmap_i | (WINDOW'(1) << chosen.bit_index);

  always_comb begin
    next_o   = next_i;
    bitmap_o = bitmap_i;
    if (chosen.in_order) begin
      class_o  = ClassInOrder;
      next_o   = seq_i + 1'b1;
      bitmap_o = shifted;
    end else if (!chosen.in_window) begin
      class_o = ClassBeyond;
    end else if (chosen.seen) begin
      class_o = ClassDuplicate;
    end else begin
      class_o  = ClassReordered;
      bitmap_o = marked;
    end
  end

endmodule
