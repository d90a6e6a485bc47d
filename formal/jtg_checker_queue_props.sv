`include "jtg_props.svh"

module jtg_checker_queue_props #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned AddrBits = $clog2(DEPTH)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                push_i,
    input logic [   WIDTH-1:0] push_data_i,
    input logic                full_o,
    input logic                pop_i,
    input logic                head_valid_o,
    input logic [   WIDTH-1:0] head_data_o,
    input logic                empty_o,
    input logic                fetch,
    input logic                store,
    input logic [AddrBits-1:0] read_addr_q,
    input logic [AddrBits-1:0] write_addr_q
);

  // the RAM and the two head registers
  localparam int unsigned Capacity = DEPTH + 2;
  localparam int unsigned CountBits = $clog2(Capacity + 1);
  localparam int unsigned WaitBits = 3;
  localparam logic [WaitBits-1:0] HeadWaitLimit = WaitBits'(2);
  localparam int unsigned BackToBackCount = 3;

  `JTG_FORMAL_RESET
  `JTG_FREE_CHOICE(pick)

  logic pop_accepted;
  logic [CountBits-1:0] count_q;
  logic tracking_q;
  logic [CountBits-1:0] ahead_q;
  logic [WIDTH-1:0] tracked_q;
  logic [WaitBits-1:0] head_wait_q;
  logic popped_q;

  assign pop_accepted = pop_i && head_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      tracking_q  <= 1'b0;
      ahead_q     <= '0;
      tracked_q   <= '0;
      head_wait_q <= '0;
      popped_q    <= 1'b0;
    end else begin
      count_q <= count_q + CountBits'(push_i) - CountBits'(pop_accepted);
      if (tracking_q) begin
        if (pop_accepted) begin
          tracking_q <= (ahead_q != '0);
          ahead_q    <= ahead_q - 1'b1;
        end
      end else if (push_i && pick) begin
        tracking_q <= 1'b1;
        ahead_q    <= count_q - CountBits'(pop_accepted);
        tracked_q  <= push_data_i;
      end
      if (head_valid_o || (count_q == '0)) begin
        head_wait_q <= '0;
      end else if (head_wait_q != '1) begin
        head_wait_q <= head_wait_q + 1'b1;
      end
      popped_q <= pop_accepted;
    end
  end

  // users
  `JTG_REQUIRE(QueuePushWithRoom, !push_i || !full_o)
  `JTG_REQUIRE(QueuePopWithHead, !pop_i || head_valid_o)

  // count and flags
  `JTG_PROVE(QueueCountInRange, count_q <= CountBits'(Capacity))
  `JTG_PROVE(QueueEmptyMatches, empty_o == (count_q == '0))
  `JTG_PROVE(QueueNoCollision, !(fetch && store && (read_addr_q == write_addr_q)))

  // order, nothing lost or duplicated
  `JTG_PROVE(QueueTrackedInside, !tracking_q || (ahead_q < count_q))
  `JTG_PROVE(QueueTrackedLeavesInTurn,
             !(tracking_q && (ahead_q == '0) && pop_accepted) || (head_data_o == tracked_q))

  // progress
  `JTG_PROVE(QueueHeadSoon, head_wait_q < HeadWaitLimit)
  `JTG_PROVE(QueueBackToBack,
             !(popped_q && (count_q >= CountBits'(BackToBackCount))) || head_valid_o)
  `JTG_PROVE(QueueHeadAfterPop, !(popped_q && (count_q != '0)) || head_valid_o)

endmodule

bind jtg_checker_queue jtg_checker_queue_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_queue_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .push_data_i (push_data_i),
    .full_o      (full_o),
    .pop_i       (pop_i),
    .head_valid_o(head_valid_o),
    .head_data_o (head_data_o),
    .empty_o     (empty_o),
    .fetch       (fetch),
    .store       (store),
    .read_addr_q (read_addr_q),
    .write_addr_q(write_addr_q)
);
