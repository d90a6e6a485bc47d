module jtg_sched_compare_props
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
(
    input logic signed [CycleBits+2:0] a_i,
    input logic signed [CycleBits+2:0] b_i,
    input logic signed [CycleBits+2:0] now_i
);

  localparam logic signed [CycleBits+2:0] Reach = 1 <<< (CycleBits - 1);
  localparam logic signed [CycleBits+2:0] Span = 1 <<< CycleBits;
  localparam logic signed [CycleBits+2:0] Lead = ChoiceLead;
  localparam logic signed [CycleBits+2:0] Next = 4;
  localparam logic signed [CycleBits+2:0] Block = 1 <<< RangeSlotBits;

  logic signed [CycleBits+2:0] distance;
  logic signed [CycleBits+2:0] lag;
  logic [BlockBits-1:0] block_a;
  logic [BlockBits-1:0] block_b;

  assign distance = a_i - b_i;
  assign lag      = a_i - now_i;
  assign block_a  = a_i[CycleBits-1:RangeSlotBits];
  assign block_b  = b_i[CycleBits-1:RangeSlotBits];

  // free run cycles on both sides of 2^47 and 2^48, dues any lag below 2^47 away
  always_comb begin
    if (a_i > -Span && a_i < 2 * Span && b_i > -Span && b_i < 2 * Span
        && distance > -Reach && distance < Reach) begin
      assert (cycle_lt(a_i[CycleBits-1:0], b_i[CycleBits-1:0]) == (a_i < b_i));
      assert (cycle_le(a_i[CycleBits-1:0], b_i[CycleBits-1:0]) == (a_i <= b_i));
    end
    // blocks round down, so their reach is one block shorter
    if (a_i > -Span && a_i < 2 * Span && b_i > -Span && b_i < 2 * Span
        && distance > -Reach + Block && distance < Reach - Block) begin
      assert (block_lt(block_a, block_b) == ((a_i >>> RangeSlotBits) < (b_i >>> RangeSlotBits)));
    end
    if (now_i > -Span && now_i < 2 * Span && lag > -Reach + 8 && lag < Reach - 8) begin
      assert (cycle_le(
          a_i[CycleBits-1:0], now_i[CycleBits-1:0] + cycle_t'(ChoiceLead)
      ) == (a_i <= now_i + Lead));
      assert (cycle_le(
          a_i[CycleBits-1:0], now_i[CycleBits-1:0] + cycle_t'(Next)
      ) == (a_i <= now_i + Next));
    end
  end

endmodule
