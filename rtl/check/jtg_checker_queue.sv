`include "jtg_assert.svh"

module jtg_checker_queue #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             full_o,
    input  logic             pop_i,
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_data_o,
    output logic             empty_o
);

  localparam int unsigned AddrBits = $clog2(DEPTH);
  localparam int unsigned CountBits = $clog2(DEPTH + 1);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountBits = $clog2(HeadDepth + 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(DEPTH);
  localparam logic [AddrBits-1:0] LastAddr = AddrBits'(DEPTH - 1);

  logic [AddrBits-1:0] write_addr_q;
  logic [AddrBits-1:0] read_addr_q;
  logic [CountBits-1:0] stored_q;
  logic read_pending_q;
  logic [WIDTH-1:0] read_data;
  logic [HeadCountBits-1:0] head_count;
  logic head_empty;
  logic head_push;
  logic [WIDTH-1:0] head_push_data;
  logic bypass;
  logic store;
  logic fetch;
  logic unused_head_full;

  // Entries go around the RAM only while it holds older ones or a read is in
  // flight, so order is kept. A fetch counts on the pop of this cycle, so the
  // two-entry head buffer sustains one pop a cycle.
  assign bypass = push_i && (stored_q == '0) && !read_pending_q && (32'(head_count) < HeadDepth);
  assign store = push_i && !bypass && (stored_q != FullCount);
  assign fetch = (stored_q != '0) &&
      (32'(head_count) + 32'(read_pending_q) < HeadDepth + 32'(pop_i));

  assign head_push = bypass || read_pending_q;
  assign head_push_data = read_pending_q ? read_data : push_data_i;

  // storage
  jtg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (fetch),
      .read_addr_i (read_addr_q),
      .read_data_o (read_data),
      .write_i     (store),
      .write_addr_i(write_addr_q),
      .write_data_i(push_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (store) begin
        write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
      end
      if (fetch) begin
        read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
      end
      if (store && !fetch) begin
        stored_q <= stored_q + 1'b1;
      end else if (fetch && !store) begin
        stored_q <= stored_q - 1'b1;
      end
      read_pending_q <= fetch;
    end
  end

  // head buffer
  jtg_fifo #(
      .DEPTH(HeadDepth),
      .WIDTH(WIDTH)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (head_push),
      .push_data_i(head_push_data),
      .full_o     (unused_head_full),
      .pop_i      (pop_i),
      .pop_data_o (head_data_o),
      .empty_o    (head_empty),
      .count_o    (head_count)
  );

  assign head_valid_o = !head_empty;
  assign empty_o = head_empty && (stored_q == '0) && !read_pending_q;
  assign full_o = (stored_q == FullCount);

  `JTG_ASSERT_STATIC(DepthPowerOfTwo, DEPTH == (1 << AddrBits))
  `JTG_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `JTG_ASSERT(NoPopWhenEmpty, pop_i |-> head_valid_o)
  `JTG_ASSERT(HeadFilledWhileStored, (stored_q != '0) && !read_pending_q |-> head_valid_o)
  `JTG_ASSERT(StoredInRange, stored_q <= FullCount)

endmodule
