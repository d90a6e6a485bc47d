`include "jtg_assert.svh"

module jtg_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned PointerBits = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 push_i,
    input  logic [    WIDTH-1:0] push_data_i,
    output logic                 full_o,
    input  logic                 pop_i,
    output logic [    WIDTH-1:0] pop_data_o,
    output logic                 empty_o,
    output logic [CountBits-1:0] count_o
);

  localparam logic [PointerBits-1:0] LastEntry = PointerBits'(DEPTH - 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PointerBits-1:0] write_pointer_q;
  logic [PointerBits-1:0] read_pointer_q;
  logic [CountBits-1:0] count_q;
  logic push_accepted;
  logic pop_accepted;

  assign full_o = (count_q == FullCount);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign pop_data_o = storage_q[read_pointer_q];

  // an illegal push or pop is dropped as well as flagged
  assign push_accepted = push_i && !full_o;
  assign pop_accepted = pop_i && !empty_o;

  // storage
  always_ff @(posedge clk_i) begin
    if (push_accepted) begin
      storage_q[write_pointer_q] <= push_data_i;
    end
  end

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push_accepted) begin
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop_accepted) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push_accepted && !pop_accepted) begin
        count_q <= count_q + 1'b1;
      end else if (pop_accepted && !push_accepted) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // handshakes and invariants
  `JTG_ASSERT_STATIC(DepthAtLeastTwo, DEPTH >= 2)
  `JTG_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `JTG_ASSERT(NoPopWhenEmpty, pop_i |-> !empty_o)
  `JTG_ASSERT(CountInRange, count_q <= FullCount)
  `JTG_ASSERT_KNOWN(ControlKnown, {push_i, pop_i, count_q})
  `JTG_ASSERT(HeadKnown, !empty_o |-> !$isunknown(pop_data_o))

endmodule
