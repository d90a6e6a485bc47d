`include "jtg_props.svh"

module jtg_checker_window_props
  import jtg_pkg::*;
#(
    parameter int unsigned WINDOW = DefaultWindow
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                valid_i,
    input logic                forward_i,
    input seq_t                result_next_i,
    input logic   [WINDOW-1:0] result_bitmap_i,
    input seq_t                read_next_i,
    input logic   [WINDOW-1:0] read_bitmap_i,
    input seq_t                next_i,
    input logic   [WINDOW-1:0] bitmap_i,
    input seq_t                seq_i,
    input class_e              class_o,
    input seq_t                next_o,
    input logic   [WINDOW-1:0] bitmap_o
);

  typedef logic [WINDOW-1:0] bitmap_t;

  `JTG_FORMAL_RESET

  // the classification table, with d = seq - next as a signed value
  function automatic class_e table_class(seq_t next, bitmap_t bitmap, seq_t seq);
    seq_t ahead;
    seq_t behind;
    ahead  = seq - next;
    behind = next - seq;
    if (!ahead[SeqBits-1]) begin
      return ClassInOrder;
    end
    if (behind > seq_t'(WINDOW)) begin
      return ClassBeyond;
    end
    return bitmap[behind-1'b1] ? ClassDuplicate : ClassReordered;
  endfunction

  function automatic bitmap_t table_bitmap(seq_t next, bitmap_t bitmap, seq_t seq);
    logic [SeqBits:0] shift;
    seq_t behind;
    class_e decided;
    shift   = {1'b0, seq - next} + 1'b1;
    behind  = next - seq;
    decided = table_class(next, bitmap, seq);
    unique case (decided)
      ClassInOrder: begin
        return (shift >= (SeqBits + 1)'(WINDOW)) ? bitmap_t'(1) : ((bitmap << shift) | bitmap_t'(1));
      end
      ClassReordered: return bitmap | (bitmap_t'(1) << (behind - 1'b1));
      default: return bitmap;
    endcase
  endfunction

  function automatic seq_t table_next(seq_t next, bitmap_t bitmap, seq_t seq);
    return (table_class(next, bitmap, seq) == ClassInOrder) ? seq + 1'b1 : next;
  endfunction

  // the state handed in is the forwarded or the stored one
  seq_t selected_next;
  bitmap_t selected_bitmap;

  assign selected_next   = forward_i ? result_next_i : read_next_i;
  assign selected_bitmap = forward_i ? result_bitmap_i : read_bitmap_i;

  `JTG_REQUIRE(WindowStateSelected,
               !valid_i || ((next_i == selected_next) && (bitmap_i == selected_bitmap)))

  `JTG_PROVE(WindowClassMatches, !valid_i || (class_o == table_class(next_i, bitmap_i, seq_i)))
  `JTG_PROVE(WindowNextMatches, !valid_i || (next_o == table_next(next_i, bitmap_i, seq_i)))
  `JTG_PROVE(WindowBitmapMatches, !valid_i || (bitmap_o == table_bitmap(next_i, bitmap_i, seq_i)))

endmodule
