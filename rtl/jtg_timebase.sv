`include "jtg_assert.svh"

module jtg_timebase
  import jtg_pkg::*;
  import jtg_regs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       inc_commit_i,
    input  logic         [IncBits-1:0] inc_i,
    input  logic                       step_i,
    input  time_t                      step_value_i,
    input  time_events_t               arm_i,
    input  time_t                      start_time_i,
    input  time_t                      stop_time_i,
    input  time_t                      apply_time_i,
    input  time_t                      snapshot_time_i,
    output time_word_t                 time_o,
    output time_word_t                 time_ahead_o,
    output time_t                      step_history_o [StepHistory],
    output time_events_t               events_o,
    output time_events_t               armed_o
);

  localparam int unsigned LimbBits = TimeFracBits;
  localparam int unsigned AccBits = 3 * LimbBits;
  localparam int unsigned NumEvents = 4;

  typedef logic [LimbBits-1:0] limb_t;
  typedef logic [AccBits-1:0] acc_t;

  // The accumulator runs ahead of the delivered word, one limb per stage, so
  // the reset state is the accumulator of cycles 1 to 3 under the reset INC.
  localparam acc_t Acc1 = AccBits'(IncReset);
  localparam acc_t Acc2 = Acc1 + AccBits'(IncReset);
  localparam acc_t Acc3 = Acc2 + AccBits'(IncReset);
  localparam logic [LimbBits:0] LowSum1 = {1'b0, Acc1[LimbBits-1:0]} + {1'b0, IncReset[LimbBits-1:0]};
  localparam logic [LimbBits:0] LowSum2 = {1'b0, Acc2[LimbBits-1:0]} + {1'b0, IncReset[LimbBits-1:0]};
  localparam logic [LimbBits:0] MidSum1 = {1'b0, Acc1[2*LimbBits-1:LimbBits]}
                                        + {1'b0, IncReset[2*LimbBits-1:LimbBits]}
                                        + (LimbBits + 1)'(LowSum1[LimbBits]);
  localparam limb_t LowReset = Acc3[LimbBits-1:0];
  localparam logic LowCarryReset = LowSum2[LimbBits];
  localparam limb_t MidReset = Acc2[2*LimbBits-1:LimbBits];
  localparam logic MidCarryReset = MidSum1[LimbBits];
  localparam limb_t MidLateReset = Acc1[2*LimbBits-1:LimbBits];
  localparam limb_t HighReset = Acc1[AccBits-1:2*LimbBits];

  typedef struct packed {
    limb_t high;
    limb_t low;
  } step_halves_t;

  // step stages a, b and c are three, two and one cycles ahead of their cycle
  logic [IncBits-1:0] inc_q;
  step_halves_t step_a_q;
  logic step_a_valid_q;
  step_halves_t step_b_q;
  logic step_b_valid_q;
  step_halves_t step_c_q;
  logic step_c_valid_q;
  logic [LimbBits:0] mid_addend_q;
  limb_t high_addend_q;
  limb_t low_q;
  logic low_carry_q;
  limb_t mid_q;
  logic mid_carry_q;
  limb_t mid_late_q;
  limb_t high_q;
  epoch_t epoch_ahead_q;
  cycle_t cycle_ahead_q;
  time_t history_ahead_q[StepHistory];
  time_word_t time_q;
  time_t history_q[StepHistory];

  logic [LimbBits:0] low_sum;
  logic [LimbBits:0] mid_sum;
  logic [LimbBits:0] mid_addend_d;
  limb_t high_sum;

  // limb adders
  assign low_sum = {1'b0, low_q} + {1'b0, inc_q[LimbBits-1:0]};
  assign mid_sum = {1'b0, mid_q} + {1'b0, mid_addend_q[LimbBits-1:0]} + (LimbBits + 1)'(low_carry_q);
  assign high_sum = high_q + high_addend_q + LimbBits'(mid_carry_q);

  // addends, one stage ahead of their limb
  assign mid_addend_d = {1'b0, inc_q[IncBits-1:LimbBits]} + {1'b0, step_a_q.low};

  // INC and step enter three cycles ahead of the cycle they act in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q          <= IncReset;
      step_a_q       <= '0;
      step_a_valid_q <= 1'b0;
    end else begin
      if (inc_commit_i) begin
        inc_q <= inc_i;
      end
      step_a_q       <= step_i ? step_value_i : '0;
      step_a_valid_q <= step_i;
    end
  end

  // accumulator pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_b_q       <= '0;
      step_b_valid_q <= 1'b0;
      step_c_q       <= '0;
      step_c_valid_q <= 1'b0;
      mid_addend_q   <= {1'b0, IncReset[IncBits-1:LimbBits]};
      high_addend_q  <= '0;
      low_q          <= LowReset;
      low_carry_q    <= LowCarryReset;
      mid_q          <= MidReset;
      mid_carry_q    <= MidCarryReset;
      mid_late_q     <= MidLateReset;
      high_q         <= HighReset;
    end else begin
      step_b_q       <= step_a_q;
      step_b_valid_q <= step_a_valid_q;
      step_c_q       <= step_b_q;
      step_c_valid_q <= step_b_valid_q;
      mid_addend_q   <= mid_addend_d;
      high_addend_q  <= step_b_q.high + LimbBits'(mid_addend_q[LimbBits]);
      low_q          <= low_sum[LimbBits-1:0];
      low_carry_q    <= low_sum[LimbBits];
      mid_q          <= mid_sum[LimbBits-1:0];
      mid_carry_q    <= mid_sum[LimbBits];
      mid_late_q     <= mid_q;
      high_q         <= high_sum;
    end
  end

  // epoch, step history and cycle, one cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_ahead_q <= '0;
      cycle_ahead_q <= cycle_t'(1);
      for (int i = 0; i < StepHistory; i++) begin
        history_ahead_q[i] <= '0;
      end
    end else begin
      cycle_ahead_q <= cycle_ahead_q + 1'b1;
      if (step_c_valid_q) begin
        epoch_ahead_q      <= epoch_ahead_q + 1'b1;
        history_ahead_q[0] <= step_c_q;
        for (int i = 1; i < StepHistory; i++) begin
          history_ahead_q[i] <= history_ahead_q[i-1];
        end
      end
    end
  end

  assign time_ahead_o = '{epoch: epoch_ahead_q, now: {high_q, mid_late_q}, cycle: cycle_ahead_q};

  // delivered word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      for (int i = 0; i < StepHistory; i++) begin
        history_q[i] <= '0;
      end
    end else begin
      time_q    <= time_ahead_o;
      history_q <= history_ahead_q;
    end
  end

  assign time_o = time_q;
  assign step_history_o = history_q;

  // programmed-time events
  logic [NumEvents-1:0] arm_vector;
  logic [NumEvents-1:0] fire_vector;
  logic [NumEvents-1:0] armed_vector;
  time_t event_time[NumEvents];

  assign arm_vector = arm_i;
  assign event_time[3] = start_time_i;
  assign event_time[2] = stop_time_i;
  assign event_time[1] = apply_time_i;
  assign event_time[0] = snapshot_time_i;

  for (genvar event_index = 0; event_index < NumEvents; event_index++) begin : g_event
    jtg_timebase_event u_event (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .arm_i            (arm_vector[event_index]),
        .arm_time_i       (event_time[event_index]),
        .time_low_ahead2_i(mid_q),
        .time_high_ahead_i(high_q),
        .fire_o           (fire_vector[event_index]),
        .armed_o          (armed_vector[event_index])
    );
  end

  assign events_o = fire_vector;
  assign armed_o  = armed_vector;

  // invariants
  `JTG_ASSERT(CycleAdvances, cycle_ahead_q == time_q.cycle + 1'b1)
  `JTG_ASSERT(EpochStepsByOne,
              (time_ahead_o.epoch == time_q.epoch) || (time_ahead_o.epoch == time_q.epoch + 1'b1))
  `JTG_ASSERT_KNOWN(CommandsKnown, {inc_commit_i, step_i, arm_i})
  `JTG_ASSERT_KNOWN(TimeKnown, time_q)

endmodule
