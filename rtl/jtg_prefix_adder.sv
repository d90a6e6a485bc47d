module jtg_prefix_adder #(
    parameter int unsigned WIDTH = 8
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o,
    output logic             carry_o
);

  // The carry in sits below bit 0 as a generate, so every carry is a prefix of one network.
  // Synthesis maps a + operator to a ripple chain, which the wide sums of the scheduler cannot
  // afford, so the Kogge-Stone network is written out here.
  localparam int unsigned Positions = WIDTH + 1;
  localparam int unsigned Levels = $clog2(Positions);

  logic [WIDTH-1:0] half_sum;
  logic [Positions-1:0] carry_generate;
  logic [Positions-1:0] carry_propagate;

  assign half_sum = a_i ^ b_i;

  always_comb begin
    carry_generate  = {a_i & b_i, carry_i};
    carry_propagate = {half_sum, 1'b0};
    for (int level = 0; level < Levels; level++) begin
      carry_generate  = carry_generate | (carry_propagate & (carry_generate << (1 << level)));
      carry_propagate = carry_propagate & (carry_propagate << (1 << level));
    end
  end

  assign sum_o   = half_sum ^ carry_generate[WIDTH-1:0];
  assign carry_o = carry_generate[WIDTH];

endmodule
