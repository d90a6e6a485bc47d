`include "jtg_assert.svh"

module jtg_checker_lost
  import jtg_pkg::*;
#(
    parameter int unsigned WINDOW = DefaultWindow
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  stat_update_t              update_i,
    input  logic                      late_i,
    input  seq_t                      seq_i,
    input  seq_t                      next_i,
    input  logic         [WINDOW-1:0] bitmap_i,
    output logic                      update_valid_o,
    output stat_update_t              update_o,
    output logic                      late_o
);

  localparam int unsigned IndexBits = $clog2(WINDOW);
  localparam int unsigned ZeroBits = $clog2(WINDOW + 1);
  localparam int unsigned LostBits = EventCountBits;

  logic distance_valid_q;
  stat_update_t distance_update_q;
  logic distance_late_q;
  seq_t seq_q;
  seq_t next_q;
  logic [WINDOW-1:0] distance_bitmap_q;

  logic shift_valid_q;
  stat_update_t shift_update_q;
  logic shift_late_q;
  seq_t distance_q;
  logic [WINDOW-1:0] bitmap_q;

  logic in_order;
  logic far_ahead;
  logic past_window;
  logic [WINDOW-1:0] shifted_out;
  logic [ZeroBits-1:0] zero_tree[2*WINDOW];
  logic [LostBits-1:0] skipped;

  logic count_valid_q;
  stat_update_t count_update_q;
  logic count_late_q;
  logic [ZeroBits-1:0] zeros_q;
  logic [LostBits-1:0] skipped_q;
  stat_update_t counted;

  // inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_valid_q <= 1'b0;
      distance_late_q  <= 1'b0;
    end else begin
      distance_valid_q <= valid_i;
      distance_late_q  <= valid_i && late_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      distance_update_q <= update_i;
      seq_q             <= seq_i;
      next_q            <= next_i;
      distance_bitmap_q <= bitmap_i;
    end
  end

  // distance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
      shift_late_q  <= 1'b0;
    end else begin
      shift_valid_q <= distance_valid_q;
      shift_late_q  <= distance_late_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (distance_valid_q) begin
      shift_update_q <= distance_update_q;
      distance_q     <= seq_q - next_q;
      bitmap_q       <= distance_bitmap_q;
    end
  end

  // zeros shifted out and sequences that never fit
  assign in_order = (shift_update_q.cls == ClassInOrder);
  assign far_ahead = |distance_q[SeqBits-1:IndexBits+1];
  assign past_window = |distance_q[SeqBits-1:IndexBits];
  assign shifted_out = far_ahead ? '1 : ~({1'b0, {(WINDOW - 1) {1'b1}}} >> distance_q[IndexBits:0]);
  assign skipped = past_window ? LostBits'(distance_q - seq_t'(WINDOW - 1)) : '0;

  // balanced adder tree with the leaves at WINDOW and up
  always_comb begin
    zero_tree[0] = '0;
    for (int i = 0; i < WINDOW; i++) begin
      zero_tree[WINDOW+i] = ZeroBits'(shifted_out[i] && !bitmap_q[i]);
    end
    for (int i = WINDOW - 1; i >= 1; i--) begin
      zero_tree[i] = zero_tree[2*i] + zero_tree[2*i+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_late_q  <= 1'b0;
    end else begin
      count_valid_q <= shift_valid_q;
      count_late_q  <= shift_late_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift_valid_q) begin
      count_update_q <= shift_update_q;
      zeros_q        <= in_order ? zero_tree[1] : '0;
      skipped_q      <= in_order ? skipped : '0;
    end
  end

  // sum and output
  always_comb begin
    counted = count_update_q;
    counted.lost = skipped_q + LostBits'(zeros_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_o <= 1'b0;
      late_o         <= 1'b0;
    end else begin
      update_valid_o <= count_valid_q;
      late_o         <= count_late_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_valid_q) begin
      update_o <= counted;
    end
  end

  `JTG_ASSERT(LateOnlyWithUpdate, late_o |-> update_valid_o)
  `JTG_ASSERT(LostOnlyInOrder,
              update_valid_o && update_o.cls != ClassInOrder |-> update_o.lost == '0)
  `JTG_ASSERT_KNOWN(ValidKnown, update_valid_o)
  `JTG_ASSERT(UpdateKnown, update_valid_o |-> !$isunknown(update_o))

endmodule
