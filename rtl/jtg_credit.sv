`include "jtg_assert.svh"

module jtg_credit
  import jtg_pkg::*;
#(
    parameter int unsigned NUM_PORTS = DefaultNumPorts
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_done_i,
    input  logic          [               15:0] credit_tdata_i,
    input  logic                                credit_tvalid_i,
    output logic                                credit_tready_o,
    input  logic                                running_i,
    input  credit_t                             credit_init_i    [NUM_PORTS][NumChannels],
    input  logic          [StarveTimerBits-1:0] starve_timeout_i [NUM_PORTS][NumChannels],
    input  logic          [ DrainTimerBits-1:0] drain_time_i     [NUM_PORTS],
    input  logic          [      NUM_PORTS-1:0] resync_i,
    input  logic          [      NUM_PORTS-1:0] consume_valid_i,
    input  channel_t                            consume_channel_i[NUM_PORTS],
    input  logic          [    NumChannels-1:0] offer_i          [NUM_PORTS],
    input  logic          [      NUM_PORTS-1:0] port_idle_i,
    output logic          [    NumChannels-1:0] credit_ok_o      [NUM_PORTS],
    output logic          [    NumChannels-1:0] credit_next_ok_o [NUM_PORTS],
    output logic          [      NUM_PORTS-1:0] quiesce_o,
    output credit_t                             credit_count_o   [NUM_PORTS][NumChannels],
    output resync_phase_e                       resync_phase_o   [NUM_PORTS],
    output logic          [      NUM_PORTS-1:0] overflow_o,
    output logic                                overflow_error_o,
    output logic                                starved_error_o
);

  // sideband, applied in the cycle after its transfer
  credit_return_t transfer;
  logic accept;
  logic transfer_valid;
  logic return_valid_q;
  port_t return_port_q;
  channel_t return_channel_q;
  logic [CreditCountBits-1:0] return_count_q;
  logic running_q;
  logic start_load;

  assign transfer = credit_tdata_i;

  logic unused_reserved;
  assign unused_reserved = ^transfer.reserved;
  assign credit_tready_o = init_done_i;
  assign accept = credit_tvalid_i && credit_tready_o;
  assign transfer_valid = accept && ({1'b0, transfer.port} < (PortBits + 1)'(NUM_PORTS))
                       && (transfer.count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q   <= 1'b0;
      return_port_q    <= '0;
      return_channel_q <= '0;
      return_count_q   <= '0;
      running_q        <= 1'b0;
    end else begin
      return_valid_q <= transfer_valid;
      if (accept) begin
        return_port_q    <= transfer.port;
        return_channel_q <= transfer.channel;
        return_count_q   <= transfer.count;
      end
      running_q <= running_i;
    end
  end

  // A run start is seen as the rise of running in cycle n + 1, which is the
  // load cycle, so starts that the scheduler ignores load nothing.
  assign start_load = running_i && !running_q;

  // ports
  logic [NUM_PORTS-1:0] overflow;
  logic [NUM_PORTS-1:0] starved;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    jtg_credit_port u_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .return_valid_i    (return_valid_q && (return_port_q == port_t'(p))),
        .return_channel_i  (return_channel_q),
        .return_count_i    (return_count_q),
        .transfer_valid_i  (transfer_valid && (transfer.port == port_t'(p))),
        .transfer_channel_i(transfer.channel),
        .load_i            (start_load),
        .credit_init_i     (credit_init_i[p]),
        .starve_timeout_i  (starve_timeout_i[p]),
        .drain_time_i      (drain_time_i[p]),
        .resync_i          (resync_i[p]),
        .consume_valid_i   (consume_valid_i[p]),
        .consume_channel_i (consume_channel_i[p]),
        .offer_i           (offer_i[p]),
        .port_idle_i       (port_idle_i[p]),
        .credit_ok_o       (credit_ok_o[p]),
        .credit_next_ok_o  (credit_next_ok_o[p]),
        .quiesce_o         (quiesce_o[p]),
        .count_o           (credit_count_o[p]),
        .phase_o           (resync_phase_o[p]),
        .overflow_o        (overflow[p]),
        .starved_o         (starved[p])
    );
  end

  assign overflow_o       = overflow;
  assign overflow_error_o = |overflow;
  assign starved_error_o  = |starved;

  // handshakes
  `JTG_ASSERT_STATIC(PortsInRange, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `JTG_ASSERT(TransferHeldUntilReady,
              credit_tvalid_i && !credit_tready_o |=> credit_tvalid_i && $stable(credit_tdata_i))
  `JTG_ASSERT(ReadyStaysHigh, credit_tready_o |=> credit_tready_o)
  `JTG_ASSERT_KNOWN(SidebandValidKnown, credit_tvalid_i)

endmodule
