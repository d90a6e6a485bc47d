module jtg_checker_window
  import jtg_pkg::*;
#(
    parameter int unsigned WINDOW = DefaultWindow
) (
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

  typedef logic [HighBits-1:0] high_t;

  logic [LowBits:0] low_difference;
  logic borrow;
  high_t seq_high;
  high_t seq_high_up;
  high_t seq_high_down;
  high_t next_high;
  logic in_order;
  logic in_window;
  logic far_ahead;
  logic [IndexBits-1:0] bit_index;
  logic seen;
  logic [WINDOW-1:0] shifted;
  logic [WINDOW-1:0] marked;

  // The class comes from a magnitude compare and equality tests on the high
  // bits, with the sequence's neighbours formed from the register before the
  // state arrives. Only the low bits of the distance are subtracted here.
  assign low_difference = {1'b0, seq_i[LowBits-1:0]} - {1'b0, next_i[LowBits-1:0]};
  assign borrow = low_difference[LowBits];
  assign seq_high = seq_i[SeqBits-1:LowBits];
  assign seq_high_up = seq_high + 1'b1;
  assign seq_high_down = seq_high - 1'b1;
  assign next_high = next_i[SeqBits-1:LowBits];

  assign in_order = !(seq_i[SeqBits-1] ^ next_i[SeqBits-1] ^
                      (seq_i[SeqBits-2:0] < next_i[SeqBits-2:0]));
  assign in_window = low_difference[IndexBits] &&
      (borrow ? (seq_high == next_high) : (seq_high_up == next_high));
  assign far_ahead = borrow ? (seq_high_down != next_high) : (seq_high != next_high);

  // in order: shift up by distance + 1 and set bit 0
  assign shifted = far_ahead ? WINDOW'(1) :
      (({bitmap_i[WINDOW-2:0], 1'b0} << low_difference[IndexBits:0]) | WINDOW'(1));

  // reordered: bit -distance - 1 is the one's complement of the distance
  assign bit_index = ~low_difference[IndexBits-1:0];
  assign seen = bitmap_i[bit_index];
  assign marked = bitmap_i | (WINDOW'(1) << bit_index);

  always_comb begin
    next_o   = next_i;
    bitmap_o = bitmap_i;
    if (in_order) begin
      class_o  = ClassInOrder;
      next_o   = seq_i + 1'b1;
      bitmap_o = shifted;
    end else if (!in_window) begin
      class_o = ClassBeyond;
    end else if (seen) begin
      class_o = ClassDuplicate;
    end else begin
      class_o  = ClassReordered;
      bitmap_o = marked;
    end
  end

endmodule
