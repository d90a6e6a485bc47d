`include "jtg_assert.svh"

module jtg_sched_gap
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
(
    input  profile_t                     profile_i,
    input  logic                         restart_i,
    input  flow_state_t                  state_i,
    input  logic        [          31:0] seed_i,
    input  logic        [  FracBits-1:0] fraction_i,
    input  half_t                        half_i,
    input  logic        [GapIntBits-1:0] spread_i,
    output gap_t                         gap_o,
    output delta_t                       delta_o,
    output gap_t                         ramp_o,
    output logic        [          31:0] xorshift_o,
    output logic        [          15:0] position_o
);

  localparam int unsigned ProductBits = HalfBits + GapIntBits;
  localparam int unsigned PositionBits = 16;

  typedef logic [ProductBits-1:0] product_t;
  typedef logic [GapSumBits:0] compare_t;

  typedef struct packed {
    gap_sum_t sum;
    gap_sum_t carry;
  } gap_pair_t;

  typedef struct packed {
    product_t sum;
    product_t carry;
  } product_pair_t;

  function automatic gap_pair_t compress_gap(gap_sum_t x, gap_sum_t y, gap_sum_t z);
    compress_gap.sum   = x ^ y ^ z;
    compress_gap.carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic product_pair_t compress_product(product_t x, product_t y, product_t z);
    compress_product.sum   = x ^ y ^ z;
    compress_product.carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  typedef struct packed {
    compare_t sum;
    compare_t carry;
  } compare_pair_t;

  function automatic compare_pair_t compress_compare(compare_t x, compare_t y, compare_t z);
    compress_compare.sum   = x ^ y ^ z;
    compress_compare.carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // profile state
  logic [31:0] xorshift;
  logic [PositionBits-1:0] position;
  logic [PositionBits-1:0] position_next;
  logic position_carry;
  logic [PositionBits:0] burst_difference;
  logic burst_reached;
  logic first_gap;

  assign xorshift = restart_i ? seed_state(seed_i) : state_i.xorshift;
  assign xorshift_o = (profile_i.kind == ProfileRandom) ? xorshift_step(xorshift) : xorshift;
  assign position = restart_i ? '0 : state_i.burst_position;

  jtg_prefix_adder #(
      .WIDTH(PositionBits)
  ) u_position_next (
      .a_i    (position),
      .b_i    ('0),
      .carry_i(1'b1),
      .sum_o  (position_next),
      .carry_o(position_carry)
  );

  // position < burst - 1 with a zero burst counting as 1 is position + 1 < burst, taken
  // from the borrow of a subtraction in one more bit
  jtg_prefix_adder #(
      .WIDTH(PositionBits + 1)
  ) u_burst_compare (
      .a_i    ({position_carry, position_next}),
      .b_i    (~{1'b0, profile_i.burst}),
      .carry_i(1'b1),
      .sum_o  (burst_difference),
      .carry_o(burst_reached)
  );

  assign first_gap = !burst_reached;

  always_comb begin
    position_o = position;
    if (profile_i.kind == ProfileOnOff) begin
      position_o = first_gap ? position_next : '0;
    end
  end

  // The 16 rows of the product of the registered half and spread reduce to two in six levels
  // of carry-save adders, and the profile's gap joins them last, because it arrives late.
  product_t rows[HalfBits];
  product_t level_1[11];
  product_t level_2[8];
  product_t level_3[6];
  product_t level_4[4];
  product_t level_5[3];
  product_pair_t product;

  always_comb begin
    for (int row = 0; row < HalfBits; row++) begin
      rows[row] = half_i[row] ? product_t'(spread_i) << row : '0;
    end
    for (int k = 0; k < 5; k++) begin
      {level_1[2*k], level_1[2*k+1]} = compress_product(rows[3*k], rows[3*k+1], rows[3*k+2]);
    end
    level_1[10] = rows[15];
    for (int k = 0; k < 3; k++) begin
      {level_2[2*k], level_2[2*k+1]} =
          compress_product(level_1[3*k], level_1[3*k+1], level_1[3*k+2]);
    end
    level_2[6] = level_1[9];
    level_2[7] = level_1[10];
    for (int k = 0; k < 2; k++) begin
      {level_3[2*k], level_3[2*k+1]} =
          compress_product(level_2[3*k], level_2[3*k+1], level_2[3*k+2]);
    end
    level_3[4] = level_2[6];
    level_3[5] = level_2[7];
    for (int k = 0; k < 2; k++) begin
      {level_4[2*k], level_4[2*k+1]} =
          compress_product(level_3[3*k], level_3[3*k+1], level_3[3*k+2]);
    end
    {level_5[0], level_5[1]} = compress_product(level_4[0], level_4[1], level_4[2]);
    level_5[2] = level_4[3];
    product = compress_product(level_5[0], level_5[1], level_5[2]);
  end

  // The delta over a gap G from an ideal time with fraction f is (G + f - 1) >> 24, with
  // f - 1 taken below 2^24, which is all ones for f = 0.
  logic [FracBits-1:0] fraction_less;
  logic unused_fraction_carry;

  jtg_prefix_adder #(
      .WIDTH(FracBits)
  ) u_fraction_less (
      .a_i    (fraction_i),
      .b_i    ('1),
      .carry_i(1'b0),
      .sum_o  (fraction_less),
      .carry_o(unused_fraction_carry)
  );

  // deltas of the plain gaps, each summed on its own
  localparam int unsigned PlainGaps = 3;

  gap_t plain_gap[PlainGaps];
  gap_t plain_sum[PlainGaps];
  logic [PlainGaps-1:0] plain_carry;
  delta_t plain_delta[PlainGaps];
  logic [PlainGaps-1:0][FracBits-1:0] unused_plain_low;

  assign plain_gap[0] = profile_i.gap_a;
  assign plain_gap[1] = profile_i.gap_b;
  assign plain_gap[2] = '1;

  for (genvar g = 0; g < PlainGaps; g++) begin : g_plain
    jtg_prefix_adder #(
        .WIDTH(GapBits)
    ) u_delta (
        .a_i    (plain_gap[g]),
        .b_i    (gap_t'(fraction_less)),
        .carry_i(1'b0),
        .sum_o  (plain_sum[g]),
        .carry_o(plain_carry[g])
    );

    assign plain_delta[g] = {plain_carry[g], plain_sum[g][GapBits-1:FracBits]};
    assign unused_plain_low[g] = plain_sum[g][FracBits-1:0];
  end

  // The ramp steps the gap of the flow's last cell with the STEP and B read now. G + STEP, its
  // delta and the clamp compare are summed side by side, and the compare picks B or the sum.
  logic ramp_restart;
  logic ramp_falling;
  gap_sum_t ramp_step;
  gap_sum_t ramp_sum;
  logic unused_ramp_carry;
  gap_pair_t ramp_delta_pair;
  gap_sum_t ramp_delta_sum;
  logic unused_ramp_delta_carry;
  compare_pair_t ramp_compare_pair;
  compare_t ramp_compare;
  logic unused_ramp_compare_carry;
  logic ramp_limited;
  gap_t ramp;
  delta_t ramp_delta;

  assign ramp_restart = restart_i || state_i.ramp_restart;
  assign ramp_falling = profile_i.step[GapBits-1];
  assign ramp_step = {ramp_falling, profile_i.step};

  jtg_prefix_adder #(
      .WIDTH(GapSumBits)
  ) u_ramp_sum (
      .a_i    ({1'b0, state_i.ramp_gap}),
      .b_i    (ramp_step),
      .carry_i(1'b0),
      .sum_o  (ramp_sum),
      .carry_o(unused_ramp_carry)
  );

  assign ramp_delta_pair = compress_gap({1'b0, state_i.ramp_gap}, ramp_step,
                                        gap_sum_t'(fraction_less));

  jtg_prefix_adder #(
      .WIDTH(GapSumBits)
  ) u_ramp_delta (
      .a_i    (ramp_delta_pair.sum),
      .b_i    (ramp_delta_pair.carry),
      .carry_i(1'b0),
      .sum_o  (ramp_delta_sum),
      .carry_o(unused_ramp_delta_carry)
  );

  // G + STEP - B - 1 for a rising ramp and G + STEP - B for a falling one, in two more bits than
  // the gap so that a carry past 2^40 or a borrow below 0 keeps its sign
  assign ramp_compare_pair = compress_compare({2'b00, state_i.ramp_gap}, {ramp_falling, ramp_step},
                                              {2'b11, ~profile_i.gap_b});

  jtg_prefix_adder #(
      .WIDTH(GapSumBits + 1)
  ) u_ramp_compare (
      .a_i    (ramp_compare_pair.sum),
      .b_i    (ramp_compare_pair.carry),
      .carry_i(ramp_falling),
      .sum_o  (ramp_compare),
      .carry_o(unused_ramp_compare_carry)
  );

  assign ramp_limited = ramp_compare[GapSumBits] ~^ ramp_falling;

  always_comb begin
    if (ramp_restart) begin
      ramp       = profile_i.gap_a;
      ramp_delta = plain_delta[0];
    end else if (ramp_limited) begin
      ramp       = profile_i.gap_b;
      ramp_delta = plain_delta[1];
    end else begin
      ramp       = ramp_sum[GapBits-1:0];
      ramp_delta = ramp_delta_sum[GapSumBits-1:FracBits];
    end
  end

  assign ramp_o = ramp;

  // random gap A + P << 8 and its delta, the fraction added to the product ahead of A
  gap_pair_t random_pair;
  gap_pair_t fraction_pair;
  gap_pair_t delta_pair;
  gap_sum_t random;
  logic unused_random_carry;
  gap_sum_t random_delta_sum;
  logic unused_random_delta_carry;

  always_comb begin
    random_pair = compress_gap(gap_sum_t'(profile_i.gap_a), gap_sum_t'(product.sum) << 8,
                               gap_sum_t'(product.carry) << 8);
    fraction_pair = compress_gap(gap_sum_t'(fraction_less), gap_sum_t'(product.sum) << 8,
                                 gap_sum_t'(product.carry) << 8);
    delta_pair = compress_gap(gap_sum_t'(profile_i.gap_a), fraction_pair.sum, fraction_pair.carry);
  end

  jtg_prefix_adder #(
      .WIDTH(GapSumBits)
  ) u_random (
      .a_i    (random_pair.sum),
      .b_i    (random_pair.carry),
      .carry_i(1'b0),
      .sum_o  (random),
      .carry_o(unused_random_carry)
  );

  jtg_prefix_adder #(
      .WIDTH(GapSumBits)
  ) u_random_delta (
      .a_i    (delta_pair.sum),
      .b_i    (delta_pair.carry),
      .carry_i(1'b0),
      .sum_o  (random_delta_sum),
      .carry_o(unused_random_delta_carry)
  );

  always_comb begin
    unique case (profile_i.kind)
      ProfileOnOff: begin
        gap_o   = first_gap ? profile_i.gap_a : profile_i.gap_b;
        delta_o = first_gap ? plain_delta[0] : plain_delta[1];
      end
      ProfileRamp: begin
        gap_o   = ramp;
        delta_o = ramp_delta;
      end
      ProfileRandom: begin
        gap_o   = random[GapBits] ? '1 : random[GapBits-1:0];
        delta_o = random[GapBits] ? plain_delta[2] : random_delta_sum[GapSumBits-1:FracBits];
      end
      default: begin
        gap_o   = profile_i.gap_a;
        delta_o = plain_delta[0];
      end
    endcase
  end

  // length and sequence are formed beside the gap
  logic unused;

  assign unused = ^{
    profile_i.length,
    state_i.next_seq,
    burst_difference,
    unused_ramp_carry,
    ramp_sum[GapBits],
    unused_ramp_delta_carry,
    ramp_delta_sum[FracBits-1:0],
    unused_ramp_compare_carry,
    ramp_compare[GapSumBits-1:0],
    unused_fraction_carry,
    unused_plain_low,
    unused_random_carry,
    random_delta_sum[FracBits-1:0],
    unused_random_delta_carry
  };

  `JTG_ASSERT_STATIC(SpreadFits, HalfBits + GapIntBits + 8 <= GapBits)
  `JTG_ASSERT_STATIC(SixteenRows, HalfBits == 16)

endmodule
