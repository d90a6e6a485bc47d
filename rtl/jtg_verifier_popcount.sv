`include "jtg_assert.svh"

module jtg_verifier_popcount
  import jtg_pkg::*;
#(
    localparam int unsigned CountBits = $clog2(BeatBits + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic                 start_i,
    input  logic                 end_i,
    input  logic [ BeatBits-1:0] diff_i,
    output logic                 valid_o,
    output logic                 start_o,
    output logic                 end_o,
    output logic [CountBits-1:0] count_o
);

  // beat of 256 bits: 16 groups of 16, then 4 sums of 4, then one sum of 4
  localparam int unsigned GroupBits = 16;
  localparam int unsigned Groups = BeatBits / GroupBits;
  localparam int unsigned Quads = Groups / 4;
  localparam int unsigned GroupCountBits = $clog2(GroupBits + 1);
  localparam int unsigned QuadCountBits = $clog2(4 * GroupBits + 1);
  localparam int unsigned Stages = 3;

  typedef logic [GroupCountBits-1:0] group_count_t;
  typedef logic [QuadCountBits-1:0] quad_count_t;
  typedef logic [CountBits-1:0] beat_count_t;

  logic         [Stages-1:0] valid_q;
  logic         [Stages-1:0] start_q;
  logic         [Stages-1:0] end_q;
  group_count_t [Groups-1:0] group_d;
  group_count_t [Groups-1:0] group_q;
  quad_count_t  [ Quads-1:0] quad_d;
  quad_count_t  [ Quads-1:0] quad_q;
  beat_count_t               beat_d;
  beat_count_t               beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      start_q <= '0;
      end_q   <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      start_q <= {start_q[Stages-2:0], start_i};
      end_q   <= {end_q[Stages-2:0], end_i};
    end
  end

  // group counts
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_d[g] = '0;
      for (int unsigned i = 0; i < GroupBits; i++) begin
        group_d[g] += group_count_t'(diff_i[GroupBits*g+i]);
      end
    end
  end

  // quad sums
  always_comb begin
    for (int unsigned q = 0; q < Quads; q++) begin
      quad_d[q] = '0;
      for (int unsigned g = 0; g < 4; g++) begin
        quad_d[q] += quad_count_t'(group_q[4*q+g]);
      end
    end
  end

  // beat sum
  always_comb begin
    beat_d = '0;
    for (int unsigned q = 0; q < Quads; q++) begin
      beat_d += beat_count_t'(quad_q[q]);
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
    quad_q  <= quad_d;
    beat_q  <= beat_d;
  end

  assign valid_o = valid_q[Stages-1];
  assign start_o = start_q[Stages-1];
  assign end_o   = end_q[Stages-1];
  assign count_o = beat_q;

  `JTG_ASSERT_STATIC(BeatSplitsIntoQuads, Groups == 4 * Quads)
  `JTG_ASSERT(CountKnown, valid_o |-> !$isunknown(count_o))
  `JTG_ASSERT(CountInRange, valid_o |-> count_o <= CountBits'(BeatBits))

endmodule
