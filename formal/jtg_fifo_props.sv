`include "jtg_props.svh"

module jtg_fifo_props #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 push_i,
    input logic [    WIDTH-1:0] push_data_i,
    input logic                 full_o,
    input logic                 pop_i,
    input logic [    WIDTH-1:0] pop_data_o,
    input logic                 empty_o,
    input logic [CountBits-1:0] count_o
);

  localparam logic [CountBits-1:0] FullCount = CountBits'(DEPTH);

  `JTG_FORMAL_RESET
  `JTG_FREE_CHOICE(pick)

  logic push_accepted;
  logic pop_accepted;
  logic [CountBits-1:0] count_q;
  logic tracking_q;
  logic [CountBits-1:0] ahead_q;
  logic [WIDTH-1:0] tracked_q;

  assign push_accepted = push_i && !full_o;
  assign pop_accepted  = pop_i && !empty_o;

  // The tracked entry is any one pushed while none is tracked, so its
  // checks hold for every entry. Its place counts the entries ahead of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      tracked_q  <= '0;
    end else begin
      count_q <= count_q + CountBits'(push_accepted) - CountBits'(pop_accepted);
      if (tracking_q) begin
        if (pop_accepted) begin
          tracking_q <= (ahead_q != '0);
          ahead_q    <= ahead_q - 1'b1;
        end
      end else if (push_accepted && pick) begin
        tracking_q <= 1'b1;
        ahead_q    <= count_q - CountBits'(pop_accepted);
        tracked_q  <= push_data_i;
      end
    end
  end

  // count and flags
  `JTG_PROVE(FifoCountMatches, count_o == count_q)
  `JTG_PROVE(FifoEmptyMatches, empty_o == (count_q == '0))
  `JTG_PROVE(FifoFullMatches, full_o == (count_q == FullCount))

  // order, nothing lost or duplicated
  `JTG_PROVE(FifoTrackedInside, !tracking_q || (ahead_q < count_q))
  `JTG_PROVE(FifoTrackedLeavesInTurn,
             !(tracking_q && (ahead_q == '0) && pop_accepted) || (pop_data_o == tracked_q))

endmodule

bind jtg_fifo jtg_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .push_data_i(push_data_i),
    .full_o     (full_o),
    .pop_i      (pop_i),
    .pop_data_o (pop_data_o),
    .empty_o    (empty_o),
    .count_o    (count_o)
);
