`include "jtg_assert.svh"

module jtg_credit_port
  import jtg_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                return_valid_i,
    input  channel_t                            return_channel_i,
    input  logic          [CreditCountBits-1:0] return_count_i,
    input  logic                                transfer_valid_i,
    input  channel_t                            transfer_channel_i,
    input  logic                                load_i,
    input  credit_t                             credit_init_i     [NumChannels],
    input  logic          [StarveTimerBits-1:0] starve_timeout_i  [NumChannels],
    input  logic          [ DrainTimerBits-1:0] drain_time_i,
    input  logic                                resync_i,
    input  logic                                consume_valid_i,
    input  channel_t                            consume_channel_i,
    input  logic          [    NumChannels-1:0] offer_i,
    input  logic                                port_idle_i,
    output logic          [    NumChannels-1:0] credit_ok_o,
    output logic          [    NumChannels-1:0] credit_next_ok_o,
    output logic                                quiesce_o,
    output credit_t                             count_o           [NumChannels],
    output resync_phase_e                       phase_o,
    output logic                                overflow_o,
    output logic                                starved_o
);

  localparam int unsigned SumBits = CreditBits + 1;

  typedef logic [SumBits-1:0] sum_t;
  typedef logic [StarveTimerBits-1:0] starve_timer_t;
  typedef logic [DrainTimerBits-1:0] drain_timer_t;

  // resynchronization
  resync_phase_e phase_q;
  resync_phase_e phase_d;
  drain_timer_t drain_q;
  drain_timer_t drain_d;
  logic quiesce_q;
  logic resync_load;

  always_comb begin
    phase_d = phase_q;
    drain_d = drain_q;
    unique case (phase_q)
      ResyncIdle: begin
        if (resync_i) begin
          phase_d = ResyncStop;
        end
      end
      ResyncStop: begin
        if (port_idle_i) begin
          phase_d = (drain_time_i == '0) ? ResyncLoad : ResyncDrain;
          drain_d = drain_time_i;
        end
      end
      ResyncDrain: begin
        drain_d = drain_q - 1'b1;
        if (drain_q == drain_timer_t'(1)) begin
          phase_d = ResyncLoad;
        end
      end
      ResyncLoad: begin
        phase_d = ResyncIdle;
      end
      default: phase_d = ResyncIdle;
    endcase
  end

  assign resync_load = (phase_q == ResyncLoad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= ResyncIdle;
      drain_q   <= '0;
      quiesce_q <= 1'b0;
    end else begin
      phase_q   <= phase_d;
      drain_q   <= drain_d;
      quiesce_q <= (phase_d != ResyncIdle);
    end
  end

  assign quiesce_o = quiesce_q;
  assign phase_o   = phase_q;

  // counters
  // Both outcomes of a choice are prepared so that the late consume input
  // only steers the final select.
  credit_t count_q[NumChannels];
  logic [NumChannels-1:0] ok_q;
  logic [NumChannels-1:0] next_ok_q;
  logic [NumChannels-1:0] init_zero;
  logic [NumChannels-1:0] overflow;
  logic [NumChannels-1:0] starved;
  logic load;
  logic load_next;

  assign load = load_i || resync_load;
  assign load_next = (phase_d == ResyncLoad);

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    credit_t init_value;
    sum_t returned;
    sum_t keep_sum;
    sum_t take_sum;
    sum_t ceiling;
    logic keep_over;
    logic take_over;
    credit_t keep_next;
    credit_t take_next;
    logic take;
    credit_t count_d;
    logic ok_d;
    logic next_ok_d;
    logic over_d;

    assign returned = (return_valid_i && return_channel_i == channel_t'(ch)) ? sum_t'(return_count_i) : '0;
    assign init_value = credit_init_i[ch];
    assign init_zero[ch] = (init_value == '0);
    assign ceiling = sum_t'(init_value);
    assign keep_sum = sum_t'(count_q[ch]) + returned;
    assign take_sum = sum_t'(count_q[ch]) + returned - 1'b1;
    assign keep_over = (keep_sum > ceiling);
    assign take_over = (take_sum > ceiling);
    assign keep_next = keep_over ? credit_init_i[ch] : keep_sum[CreditBits-1:0];
    assign take_next = take_over ? credit_init_i[ch] : take_sum[CreditBits-1:0];
    assign take = consume_valid_i && (consume_channel_i == channel_t'(ch));

    always_comb begin
      if (load) begin
        count_d = credit_init_i[ch];
        ok_d    = (credit_init_i[ch] != '0);
        over_d  = 1'b0;
      end else if (take) begin
        count_d = take_next;
        ok_d    = (take_next != '0);
        over_d  = take_over;
      end else begin
        count_d = keep_next;
        ok_d    = (keep_next != '0);
        over_d  = keep_over;
      end
    end

    // zero test one cycle ahead, for a cycle that follows one without a choice
    // The return of this cycle's transfer is counted here, one cycle before
    // the counter applies it. The ceiling is tested after the flop instead,
    // because a write that lands next cycle already clamps the counter then.
    assign next_ok_d = load_next || ok_d || (transfer_valid_i && transfer_channel_i == channel_t'(ch));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[ch]   <= '0;
        ok_q[ch]      <= 1'b0;
        next_ok_q[ch] <= 1'b0;
      end else begin
        count_q[ch]   <= count_d;
        ok_q[ch]      <= ok_d;
        next_ok_q[ch] <= next_ok_d;
      end
    end

    assign overflow[ch] = over_d;

    // starvation
    starve_timer_t timer_q;
    starve_timer_t timer_next;
    logic reported_q;
    logic starving;
    logic timeout_hit;

    assign starving = offer_i[ch] && !ok_q[ch];
    assign timer_next = (timer_q == '1) ? timer_q : timer_q + 1'b1;
    assign timeout_hit = starving && !reported_q && (starve_timeout_i[ch] != '0)
                      && (timer_next >= starve_timeout_i[ch]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q    <= '0;
        reported_q <= 1'b0;
      end else if (resync_load || !starving) begin
        timer_q    <= '0;
        reported_q <= 1'b0;
      end else begin
        timer_q    <= timer_next;
        reported_q <= reported_q || timeout_hit;
      end
    end

    assign starved[ch] = timeout_hit && !resync_load;

    // invariants
    // The ceiling of the previous cycle is kept by hand because the
    // simulator returns another instance's value for $past in a generate loop.
`ifndef SYNTHESIS
    credit_t ceiling_last_q;

    always_ff @(posedge clk_i) begin
      ceiling_last_q <= init_value;
    end
`endif

    `JTG_ASSERT(CountWithinCeiling, count_q[ch] <= ceiling_last_q)
    `JTG_ASSERT(OkMatchesCount, ok_q[ch] == (count_q[ch] != '0))
  end

  logic overflow_q;
  logic starved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      starved_q  <= 1'b0;
    end else begin
      overflow_q <= |overflow;
      starved_q  <= |starved;
    end
  end

  assign credit_ok_o      = ok_q;
  assign credit_next_ok_o = next_ok_q & ~init_zero;
  assign count_o          = count_q;
  assign overflow_o       = overflow_q;
  assign starved_o        = starved_q;

  // handshakes and invariants
  `JTG_ASSERT(NextOkPredictsOk, !consume_valid_i && !load_i |=> ok_q == $past(credit_next_ok_o))
  `JTG_ASSERT(ConsumeNeedsCredit, consume_valid_i |-> ok_q[consume_channel_i])
  `JTG_ASSERT(NoConsumeWhileQuiesced, consume_valid_i |-> !quiesce_q)
  `JTG_ASSERT(QuiesceMatchesPhase, quiesce_q == (phase_q != ResyncIdle))
  `JTG_ASSERT(LoadLastsOneCycle, resync_load |=> phase_q == ResyncIdle)
  `JTG_ASSERT_KNOWN(InputsKnown, {return_valid_i, load_i, resync_i, consume_valid_i, offer_i,
                                  port_idle_i})

endmodule
