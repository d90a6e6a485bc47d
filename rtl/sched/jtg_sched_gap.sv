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
    output gap_sum_t                     ramp_sum_o,
    output logic        [          31:0] xorshift_o,
    output logic        [          15:0] position_o
);

  // profile state
  logic [31:0] xorshift;
  logic [15:0] burst;
  logic [15:0] position;
  logic first_gap;
  gap_t ramp;

  always_comb begin
    xorshift = restart_i ? seed_state(seed_i) : state_i.xorshift;
    xorshift_o = (profile_i.kind == ProfileRandom) ? xorshift_step(xorshift) : xorshift;
    burst = (profile_i.burst == '0) ? 16'd1 : profile_i.burst;
    position = restart_i ? '0 : state_i.burst_position;
    first_gap = position < burst - 1'b1;
    position_o = position;
    if (profile_i.kind == ProfileOnOff) begin
      position_o = first_gap ? position + 1'b1 : '0;
    end
    ramp = (restart_i || state_i.ramp_restart) ? profile_i.gap_a : state_i.ramp_gap;
    ramp_sum_o = {1'b0, ramp} + {profile_i.step[GapBits-1], profile_i.step};
  end

  // The product of the registered half and spread is formed here, beside the RAM reads, and its
  // rows join the carry-save sums of the random gap and its delta.
  logic [HalfBits+GapIntBits-1:0] product;
  gap_sum_t random;
  delta_t delta_a;
  delta_t delta_b;
  delta_t delta_ramp;
  delta_t delta_random;
  delta_t delta_full;

  assign product = half_i * spread_i;

  always_comb begin
    random = gap_sum_t'(profile_i.gap_a) + (gap_sum_t'(product) << 8);
    delta_a = gap_delta(fraction_i, gap_sum_t'(profile_i.gap_a));
    delta_b = gap_delta(fraction_i, gap_sum_t'(profile_i.gap_b));
    delta_ramp = gap_delta(fraction_i, gap_sum_t'(ramp));
    delta_random = gap_delta(fraction_i, gap_sum_t'(profile_i.gap_a) + (gap_sum_t'(product) << 8));
    delta_full = gap_delta(fraction_i, gap_sum_t'({GapBits{1'b1}}));
    unique case (profile_i.kind)
      ProfileOnOff: begin
        gap_o   = first_gap ? profile_i.gap_a : profile_i.gap_b;
        delta_o = first_gap ? delta_a : delta_b;
      end
      ProfileRamp: begin
        gap_o   = ramp;
        delta_o = delta_ramp;
      end
      ProfileRandom: begin
        gap_o   = random[GapBits] ? '1 : random[GapBits-1:0];
        delta_o = random[GapBits] ? delta_full : delta_random;
      end
      default: begin
        gap_o   = profile_i.gap_a;
        delta_o = delta_a;
      end
    endcase
  end

  // length and sequence are formed beside the gap
  logic unused;

  assign unused = ^{profile_i.length, state_i.next_seq};

  `JTG_ASSERT_STATIC(SpreadFits, HalfBits + GapIntBits + 8 <= GapBits)

endmodule
