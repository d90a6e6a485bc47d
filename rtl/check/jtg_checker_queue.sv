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
  localparam logic [CountBits-1:0] FullCount = CountBits'(DEPTH);
  localparam logic [AddrBits-1:0] LastAddr = AddrBits'(DEPTH - 1);

  logic [AddrBits-1:0] write_addr_q;
  logic [AddrBits-1:0] read_addr_q;
  logic [CountBits-1:0] stored_q;
  logic read_pending_q;
  logic [WIDTH-1:0] read_data;
  logic head_valid_q;
  logic spare_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] spare_q;
  logic head_push;
  logic [WIDTH-1:0] head_push_data;
  logic head_load;
  logic keep_head;
  logic keep_spare;
  logic spare_load;
  logic [WIDTH-1:0] spare_data;
  logic head_room;
  logic bypass;
  logic store;
  logic fetch;

  // Entries go around the RAM only while it holds older ones, so order is
  // kept. The room in the head buffer counts the pop of this cycle and the
  // read in flight, for a fetch and a bypass alike. A push may then land in
  // the buffer in the same cycle as the read data, which keeps the next entry
  // in the spare or in flight whenever the RAM is not empty, so the queue
  // sustains one pop a cycle at every depth.
  assign keep_head = pop_i ? spare_valid_q : head_valid_q;
  assign keep_spare = !pop_i && spare_valid_q;
  assign head_room = !keep_spare && !(keep_head && read_pending_q);
  assign bypass = push_i && (stored_q == '0) && head_room;
  assign store = push_i && !bypass && (stored_q != FullCount);
  assign fetch = (stored_q != '0) && head_room;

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
  // The head is a register of its own rather than a read multiplexer, since
  // the bank's merge compares both queue heads early in the cycle. The read
  // data goes ahead of a bypassed push, and the spare takes whichever of the
  // two is left over after the head.
  assign head_load  = !head_valid_q || pop_i;
  assign spare_load = !keep_spare && head_push;
  assign spare_data = keep_head ? head_push_data : push_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= spare_valid_q || head_push;
      end
      spare_valid_q <= keep_spare || (keep_head ? head_push : (read_pending_q && bypass));
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= spare_valid_q ? spare_q : head_push_data;
    end
    if (spare_load) begin
      spare_q <= spare_data;
    end
  end

  assign head_data_o = head_q;
  assign head_valid_o = head_valid_q;
  assign empty_o = !head_valid_q && (stored_q == '0) && !read_pending_q;
  assign full_o = (stored_q == FullCount);

  `JTG_ASSERT_STATIC(DepthPowerOfTwo, DEPTH == (1 << AddrBits))
  `JTG_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `JTG_ASSERT(NoPopWhenEmpty, pop_i |-> head_valid_o)
  `JTG_ASSERT(HeadFilledWhileStored, (stored_q != '0) && !read_pending_q |-> head_valid_o)
  `JTG_ASSERT(StoredInRange, stored_q <= FullCount)
  `JTG_ASSERT(HeadNoOverflow, head_valid_q && spare_valid_q && !pop_i |-> !head_push)
  `JTG_ASSERT(SpareBehindHead, spare_valid_q |-> head_valid_q)
  `JTG_ASSERT(HeadAfterPop, pop_i |=> empty_o || head_valid_o)

endmodule
