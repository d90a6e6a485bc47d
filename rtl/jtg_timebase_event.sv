`include "jtg_assert.svh"

module jtg_timebase_event
  import jtg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     arm_i,
    input  time_t                    arm_time_i,
    input  logic  [TimeFracBits-1:0] time_low_ahead2_i,
    input  logic  [  TimeBits/2-1:0] time_high_ahead_i,
    output logic                     fire_o,
    output logic                     armed_o
);

  localparam int unsigned HalfBits = TimeBits / 2;

  typedef struct packed {
    logic [HalfBits-1:0] high;
    logic [HalfBits-1:0] low;
  } time_halves_t;

  time_halves_t target_q;
  time_halves_t target_d;
  time_halves_t arm_time;
  logic armed_q;
  logic armed_d;
  logic low_reached_q;
  logic low_reached_d;
  logic fire_q;
  logic fire_d;
  logic reached;

  assign arm_time = arm_time_i;

  // target register
  assign target_d = arm_i ? arm_time : target_q;

  // Compare the low half two cycles ahead against the target that will be in
  // force then, so a new arming is seen by the low compare of cycle b + 2.
  assign low_reached_d = (time_low_ahead2_i >= target_d.low);

  // high half and fire, for the next cycle
  assign reached = (time_high_ahead_i > target_q.high)
                 || ((time_high_ahead_i == target_q.high) && low_reached_q);

  // An arming in this cycle cancels a fire of the old target next cycle,
  // because the new target replaces it.
  assign fire_d = armed_q && !arm_i && reached;

  always_comb begin
    armed_d = armed_q;
    if (fire_d) begin
      armed_d = 1'b0;
    end
    if (arm_i) begin
      armed_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q      <= '0;
      armed_q       <= 1'b0;
      low_reached_q <= 1'b0;
      fire_q        <= 1'b0;
    end else begin
      target_q      <= target_d;
      armed_q       <= armed_d;
      low_reached_q <= low_reached_d;
      fire_q        <= fire_d;
    end
  end

  assign fire_o  = fire_q;
  assign armed_o = armed_q;

  // invariants
  `JTG_ASSERT(FireOnlyWhenArmed, fire_d |-> armed_q)
  `JTG_ASSERT(DisarmAfterFire, fire_q |-> !armed_q)
  `JTG_ASSERT(NoFireAfterArm, arm_i |=> !fire_q)
  `JTG_ASSERT_KNOWN(ControlKnown, {arm_i, armed_q, fire_q})

endmodule
