`include "jtg_props.svh"

module jtg_credit_port_props
  import jtg_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                return_valid_i,
    input channel_t                            return_channel_i,
    input logic          [CreditCountBits-1:0] return_count_i,
    input logic                                transfer_valid_i,
    input channel_t                            transfer_channel_i,
    input logic                                load_i,
    input credit_t                             credit_init_i     [NumChannels],
    input logic          [StarveTimerBits-1:0] starve_timeout_i  [NumChannels],
    input logic          [ DrainTimerBits-1:0] drain_time_i,
    input logic                                consume_valid_i,
    input channel_t                            consume_channel_i,
    input logic          [    NumChannels-1:0] offer_i,
    input logic                                port_idle_i,
    input logic          [    NumChannels-1:0] credit_ok_o,
    input logic          [    NumChannels-1:0] credit_next_ok_o,
    input logic                                quiesce_o,
    input credit_t                             count_o           [NumChannels],
    input resync_phase_e                       phase_o,
    input logic                                overflow_o,
    input logic                                starved_o,
    input logic          [    NumChannels-1:0] starved,
    input logic          [StarveTimerBits-1:0] timer             [NumChannels],
    input logic                                reported          [NumChannels],
    input logic          [ DrainTimerBits-1:0] drain
);

  localparam int unsigned SumBits = CreditBits + 1;

  typedef logic [SumBits-1:0] sum_t;
  typedef logic [StarveTimerBits-1:0] streak_t;
  typedef logic [DrainTimerBits-1:0] drain_t;

  `JTG_FORMAL_RESET

  // scheduler rules
  `JTG_REQUIRE(CreditConsumeWithCredit, !consume_valid_i || credit_ok_o[consume_channel_i])
  `JTG_REQUIRE(CreditConsumeNotQuiesced, !consume_valid_i || !quiesce_o)

  // the sideband reaches the counters one cycle after its transfer
  logic transfer_valid_q;
  channel_t transfer_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_valid_q   <= 1'b0;
      transfer_channel_q <= '0;
    end else begin
      transfer_valid_q   <= transfer_valid_i;
      transfer_channel_q <= transfer_channel_i;
    end
  end

  `JTG_REQUIRE(
      CreditReturnFollowsTransfer,
      (return_valid_i == transfer_valid_q) && (!return_valid_i || ((return_channel_i == transfer_channel_q) && (return_count_i != '0))))

  logic load;
  logic [NumChannels-1:0] over;
  logic overflow_q;
  logic starved_q;

  assign load = load_i || (phase_o == ResyncLoad);

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    sum_t returned;
    sum_t sum;
    logic take;
    logic starving;
    streak_t streak_next;
    logic due;
    credit_t count_q;
    credit_t ceiling_q;
    streak_t streak_q;
    logic fired_q;
    logic next_nonzero;

    // the counter recurrence, clamped at the initial value
    assign returned = (return_valid_i && (return_channel_i == channel_t'(ch))) ?
        sum_t'(return_count_i) : '0;
    assign take = consume_valid_i && (consume_channel_i == channel_t'(ch));
    assign sum = sum_t'(count_q) + returned - sum_t'(take);
    assign over[ch] = !load && (sum > sum_t'(credit_init_i[ch]));

    // a starvation episode is a run of cycles with an offer and no credit
    assign starving = offer_i[ch] && (count_q == '0);
    assign streak_next = (streak_q == '1) ? streak_q : streak_q + 1'b1;
    assign due = starving && (starve_timeout_i[ch] != '0) && (streak_next >= starve_timeout_i[ch]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q   <= '0;
        ceiling_q <= '0;
        streak_q  <= '0;
        fired_q   <= 1'b0;
      end else begin
        ceiling_q <= credit_init_i[ch];
        if (load || over[ch]) begin
          count_q <= credit_init_i[ch];
        end else begin
          count_q <= sum[CreditBits-1:0];
        end
        if (!starving || (phase_o == ResyncLoad)) begin
          streak_q <= '0;
          fired_q  <= 1'b0;
        end else begin
          streak_q <= streak_next;
          fired_q  <= fired_q || starved[ch];
        end
      end
    end

    // the next counter when this cycle has no choice, against the early flag
    assign next_nonzero = (credit_init_i[ch] != '0)
        && ((phase_o == ResyncLoad) || ((sum_t'(count_q) + returned) != '0));

    `JTG_PROVE(CreditCountMatches, count_o[ch] == count_q)
    `JTG_PROVE(CreditNextOkMatches, load_i || (credit_next_ok_o[ch] == next_nonzero))
    `JTG_PROVE(CreditCountWithinInit, count_o[ch] <= ceiling_q)
    `JTG_PROVE(CreditOkMatches, credit_ok_o[ch] == (count_o[ch] != '0))
    `JTG_PROVE(CreditTimerMatches, (timer[ch] == streak_q) && (reported[ch] == fired_q))
    `JTG_PROVE(CreditStarvedOncePerEpisode, !(starved[ch] && fired_q))
    `JTG_PROVE(CreditStarvedWhenDue, starved[ch] == (due && !fired_q && (phase_o != ResyncLoad)))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      starved_q  <= 1'b0;
    end else begin
      overflow_q <= |over;
      starved_q  <= |starved;
    end
  end

  `JTG_PROVE(CreditOverflowMatches, overflow_o == overflow_q)
  `JTG_PROVE(CreditStarvedReported, starved_o == starved_q)

  // resynchronization progress
  resync_phase_e phase_q;
  logic stop_idle_q;
  drain_t drain_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= ResyncIdle;
      stop_idle_q  <= 1'b0;
      drain_left_q <= '0;
    end else begin
      phase_q     <= phase_o;
      stop_idle_q <= (phase_o == ResyncStop) && port_idle_i;
      if (phase_o == ResyncStop) begin
        drain_left_q <= drain_time_i;
      end else if (phase_o == ResyncDrain) begin
        drain_left_q <= drain_left_q - 1'b1;
      end
    end
  end

  `JTG_PROVE(ResyncQuiesceMatches, quiesce_o == (phase_o != ResyncIdle))
  `JTG_PROVE(ResyncStopEndsWhenIdle, !stop_idle_q || (phase_o != ResyncStop))
  `JTG_PROVE(ResyncDrainMatches, (phase_o != ResyncDrain) || (drain == drain_left_q))
  `JTG_PROVE(ResyncDrainInTime, (phase_o != ResyncDrain) || (drain_left_q != '0))
  `JTG_PROVE(ResyncLoadAfterDrain,
             !((phase_q == ResyncDrain) && (phase_o == ResyncLoad)) || (drain_left_q == '0))
  `JTG_PROVE(ResyncLoadOneCycle, !((phase_q == ResyncLoad) && (phase_o == ResyncLoad)))

endmodule

bind jtg_credit_port jtg_credit_port_props u_credit_port_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .return_valid_i(return_valid_i),
    .return_channel_i(return_channel_i),
    .return_count_i(return_count_i),
    .transfer_valid_i(transfer_valid_i),
    .transfer_channel_i(transfer_channel_i),
    .load_i(load_i),
    .credit_init_i(credit_init_i),
    .starve_timeout_i(starve_timeout_i),
    .drain_time_i(drain_time_i),
    .consume_valid_i(consume_valid_i),
    .consume_channel_i(consume_channel_i),
    .offer_i(offer_i),
    .port_idle_i(port_idle_i),
    .credit_ok_o(credit_ok_o),
    .credit_next_ok_o(credit_next_ok_o),
    .quiesce_o(quiesce_o),
    .count_o(count_o),
    .phase_o(phase_o),
    .overflow_o(overflow_o),
    .starved_o(starved_o),
    .starved(starved),
    .timer(
    '{
        g_channel[0].timer_q,
        g_channel[1].timer_q,
        g_channel[2].timer_q,
        g_channel[3].timer_q,
        g_channel[4].timer_q,
        g_channel[5].timer_q,
        g_channel[6].timer_q,
        g_channel[7].timer_q
    }
    ),
    .reported(
    '{
        g_channel[0].reported_q,
        g_channel[1].reported_q,
        g_channel[2].reported_q,
        g_channel[3].reported_q,
        g_channel[4].reported_q,
        g_channel[5].reported_q,
        g_channel[6].reported_q,
        g_channel[7].reported_q
    }
    ),
    .drain(drain_q)
);
