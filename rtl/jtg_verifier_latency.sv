`include "jtg_assert.svh"

module jtg_verifier_latency
  import jtg_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     first_i,
    input  time_t    now_i,
    input  epoch_t   epoch_i,
    input  time_t    step_history_i[StepHistory],
    input  time_t    rx_corr_i,
    input  time_t    stamp_i,
    input  epoch_t   stamp_epoch_i,
    output latency_t latency_o,
    output logic     stale_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned HalfBits = TimeBits / 2;
  localparam epoch_t StaleDistance = epoch_t'(StepHistory + 1);
  localparam time_t LatencyMax = time_t'({LatencyBits{1'b1}});

  typedef logic [HalfBits-1:0] half_t;

  // 3:2 compressor, carries already in place
  function automatic time_t [1:0] compress(time_t a, time_t b, time_t c);
    time_t sum;
    time_t carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {carry, sum};
  endfunction

  logic     [     Stages-1:0] valid_q;

  // latency as T - RX_CORR - stamp - steps, each minus taken as the inverse
  // plus one, reduced to a sum and a carry vector
  epoch_t                     distance;
  time_t    [StepHistory-1:0] steps;
  time_t    [            1:0] level_one;
  time_t    [            1:0] level_two;
  time_t    [            1:0] level_three;
  time_t    [            1:0] level_four;
  time_t    [            1:0] level_five;
  time_t                      ones;
  time_t                      sum_q;
  time_t                      carry_q;
  logic                       stale_first_q;

  // lower half
  half_t                      low_q;
  logic                       low_carry_q;
  half_t                      sum_high_q;
  half_t                      carry_high_q;
  logic                       stale_low_q;

  // full difference
  time_t                      corrected_q;
  logic                       stale_full_q;

  // clamped result, held until the next first beat has passed through
  latency_t                   latency_q;
  logic                       stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], first_i};
    end
  end

  // steps since the stamp
  always_comb begin
    distance = epoch_i - stamp_epoch_i;
    ones = time_t'(2);
    for (int unsigned i = 0; i < StepHistory; i++) begin
      steps[i] = '0;
      if (distance > epoch_t'(i) && distance < StaleDistance) begin
        steps[i] = ~step_history_i[i];
        ones += time_t'(1);
      end
    end
  end

  // seven terms to two
  always_comb begin
    level_one   = compress(now_i, ~rx_corr_i, ~stamp_i);
    level_two   = compress(steps[0], steps[1], steps[2]);
    level_three = compress(level_one[0], level_one[1], level_two[0]);
    level_four  = compress(level_two[1], ones, level_three[0]);
    level_five  = compress(level_three[1], level_four[0], level_four[1]);
  end

  always_ff @(posedge clk_i) begin
    if (first_i) begin
      sum_q <= level_five[0];
      carry_q <= level_five[1];
      stale_first_q <= (distance >= StaleDistance);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      {low_carry_q, low_q} <= {1'b0, sum_q[HalfBits-1:0]} + {1'b0, carry_q[HalfBits-1:0]};
      sum_high_q <= sum_q[TimeBits-1:HalfBits];
      carry_high_q <= carry_q[TimeBits-1:HalfBits];
      stale_low_q <= stale_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      corrected_q  <= {sum_high_q + carry_high_q + half_t'(low_carry_q), low_q};
      stale_full_q <= stale_low_q;
    end
  end

  // clamp to 0 .. 2^40 - 1
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      if (corrected_q[TimeBits-1]) begin
        latency_q <= '0;
      end else if (corrected_q > LatencyMax) begin
        latency_q <= '1;
      end else begin
        latency_q <= corrected_q[LatencyBits-1:0];
      end
      stale_q <= stale_full_q;
    end
  end

  assign latency_o = latency_q;
  assign stale_o   = stale_q;

  `JTG_ASSERT_STATIC(ThreeStepHistory, StepHistory == 3)
  `JTG_ASSERT(ResultKnown, valid_q[Stages-1] |-> !$isunknown({latency_q, stale_q}))

endmodule
