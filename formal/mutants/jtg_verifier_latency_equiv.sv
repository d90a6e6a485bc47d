// The latency pipeline against a copy with a mutant, same inputs, reset in
// the first cycle. The copy is read first and renamed to
// jtg_verifier_latency_mutant, so its array port arrives packed. A result
// register holds an unknown value until the first beat has passed through,
// so the outputs are compared from then on.
module jtg_verifier_latency_equiv
  import jtg_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   first_i,
    input time_t  now_i,
    input epoch_t epoch_i,
    input time_t  step_history_i[StepHistory],
    input time_t  rx_corr_i,
    input time_t  stamp_i,
    input epoch_t stamp_epoch_i
);

  latency_t gold_latency;
  latency_t mutant_latency;
  logic gold_stale;
  logic mutant_stale;
  logic [2:0] first_q;
  logic result_q;
  logic first_step_q = 1'b1;

  always_ff @(posedge clk_i) first_step_q <= 1'b0;
  always_comb if (first_step_q) assume (!rst_ni);

  jtg_verifier_latency u_gold (
      .clk_i,
      .rst_ni,
      .first_i,
      .now_i,
      .epoch_i,
      .step_history_i,
      .rx_corr_i,
      .stamp_i,
      .stamp_epoch_i,
      .latency_o(gold_latency),
      .stale_o  (gold_stale)
  );

  jtg_verifier_latency_mutant u_mutant (
      .clk_i,
      .rst_ni,
      .first_i,
      .now_i,
      .epoch_i,
      .step_history_i({step_history_i[0], step_history_i[1], step_history_i[2]}),
      .rx_corr_i,
      .stamp_i,
      .stamp_epoch_i,
      .latency_o(mutant_latency),
      .stale_o  (mutant_stale)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      result_q <= 1'b0;
    end else begin
      first_q  <= {first_q[1:0], first_i};
      result_q <= result_q || first_q[2];
    end
  end

  always_comb begin
    if (rst_ni && result_q) begin
      assert (gold_latency == mutant_latency && gold_stale == mutant_stale);
    end
  end

endmodule
