module jtg_credit_harness
  import jtg_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          init_done_i,
    input  logic [         15:0]                                          credit_tdata_i,
    input  logic                                                          credit_tvalid_i,
    output logic                                                          credit_tready_o,
    input  logic                                                          running_i,
    input  logic [NUM_PORTS-1:0][   NumChannels-1:0][     CreditBits-1:0] credit_init_i,
    input  logic [NUM_PORTS-1:0][   NumChannels-1:0][StarveTimerBits-1:0] starve_timeout_i,
    input  logic [NUM_PORTS-1:0][DrainTimerBits-1:0]                      drain_time_i,
    input  logic [NUM_PORTS-1:0]                                          resync_i,
    input  logic [NUM_PORTS-1:0]                                          consume_valid_i,
    input  logic [NUM_PORTS-1:0][   ChannelBits-1:0]                      consume_channel_i,
    input  logic [NUM_PORTS-1:0][   NumChannels-1:0]                      offer_i,
    input  logic [NUM_PORTS-1:0]                                          port_idle_i,
    output logic [NUM_PORTS-1:0][   NumChannels-1:0]                      credit_ok_o,
    output logic [NUM_PORTS-1:0][   NumChannels-1:0]                      credit_next_ok_o,
    output logic [NUM_PORTS-1:0]                                          quiesce_o,
    output logic [NUM_PORTS-1:0][   NumChannels-1:0][     CreditBits-1:0] credit_count_o,
    output logic [NUM_PORTS-1:0][               1:0]                      resync_phase_o,
    output logic [NUM_PORTS-1:0]                                          overflow_o,
    output logic                                                          overflow_error_o,
    output logic                                                          starved_error_o
);

  credit_t credit_init[NUM_PORTS][NumChannels];
  logic [StarveTimerBits-1:0] starve_timeout[NUM_PORTS][NumChannels];
  logic [DrainTimerBits-1:0] drain_time[NUM_PORTS];
  channel_t consume_channel[NUM_PORTS];
  logic [NumChannels-1:0] offer[NUM_PORTS];
  logic [NumChannels-1:0] credit_ok[NUM_PORTS];
  logic [NumChannels-1:0] credit_next_ok[NUM_PORTS];
  credit_t credit_count[NUM_PORTS][NumChannels];
  resync_phase_e resync_phase[NUM_PORTS];

  // inputs and outputs in separate blocks, as the early flag depends on the ceiling
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      drain_time[p] = drain_time_i[p];
      consume_channel[p] = consume_channel_i[p];
      offer[p] = offer_i[p];
      for (int ch = 0; ch < NumChannels; ch++) begin
        credit_init[p][ch] = credit_init_i[p][ch];
        starve_timeout[p][ch] = starve_timeout_i[p][ch];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_ok_o[p] = credit_ok[p];
      credit_next_ok_o[p] = credit_next_ok[p];
      resync_phase_o[p] = resync_phase[p];
      for (int ch = 0; ch < NumChannels; ch++) begin
        credit_count_o[p][ch] = credit_count[p][ch];
      end
    end
  end

  jtg_credit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .credit_tdata_i   (credit_tdata_i),
      .credit_tvalid_i  (credit_tvalid_i),
      .credit_tready_o  (credit_tready_o),
      .running_i        (running_i),
      .credit_init_i    (credit_init),
      .starve_timeout_i (starve_timeout),
      .drain_time_i     (drain_time),
      .resync_i         (resync_i),
      .consume_valid_i  (consume_valid_i),
      .consume_channel_i(consume_channel),
      .offer_i          (offer),
      .port_idle_i      (port_idle_i),
      .credit_ok_o      (credit_ok),
      .credit_next_ok_o (credit_next_ok),
      .quiesce_o        (quiesce_o),
      .credit_count_o   (credit_count),
      .resync_phase_o   (resync_phase),
      .overflow_o       (overflow_o),
      .overflow_error_o (overflow_error_o),
      .starved_error_o  (starved_error_o)
  );

endmodule
