module jtg_checker_window_harness
  import jtg_pkg::*;
#(
    parameter int unsigned WINDOW = DefaultWindow
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              forward_i,
    input seq_t              result_next_i,
    input logic [WINDOW-1:0] result_bitmap_i,
    input seq_t              read_next_i,
    input logic [WINDOW-1:0] read_bitmap_i,
    input seq_t              next_i,
    input logic [WINDOW-1:0] bitmap_i,
    input seq_t              seq_i
);

  class_e class_o;
  seq_t next_o;
  logic [WINDOW-1:0] bitmap_o;

  jtg_checker_window #(
      .WINDOW(WINDOW)
  ) u_window (
      .forward_i      (forward_i),
      .result_next_i  (result_next_i),
      .result_bitmap_i(result_bitmap_i),
      .read_next_i    (read_next_i),
      .read_bitmap_i  (read_bitmap_i),
      .next_i         (next_i),
      .bitmap_i       (bitmap_i),
      .seq_i          (seq_i),
      .class_o        (class_o),
      .next_o         (next_o),
      .bitmap_o       (bitmap_o)
  );

  jtg_checker_window_props #(
      .WINDOW(WINDOW)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (1'b1),
      .forward_i      (forward_i),
      .result_next_i  (result_next_i),
      .result_bitmap_i(result_bitmap_i),
      .read_next_i    (read_next_i),
      .read_bitmap_i  (read_bitmap_i),
      .next_i         (next_i),
      .bitmap_i       (bitmap_i),
      .seq_i          (seq_i),
      .class_o        (class_o),
      .next_o         (next_o),
      .bitmap_o       (bitmap_o)
  );

endmodule
