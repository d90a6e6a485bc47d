`include "jtg_assert.svh"

module jtg_sched_slip
  import jtg_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    sweep_i,
    input  logic   [  FlowBits-1:0] sweep_flow_i,
    // accepted first beats
    input  logic                    accept_i,
    input  logic   [  FlowBits-1:0] accept_flow_i,
    input  cycle_t                  accept_slip_i,
    // zeroing when a flow entry is written
    input  logic                    zero_i,
    input  logic   [  FlowBits-1:0] zero_flow_i,
    // table reads
    input  logic                    table_i,
    input  logic   [  FlowBits-1:0] table_flow_i,
    output logic                    table_done_o,
    output logic   [4*SlipBits-1:0] table_data_o
);

  typedef logic [SlipBits-1:0] count_t;

  typedef struct packed {
    count_t sent;
    count_t largest;
    count_t sum;
    count_t slipped;
  } slip_word_t;

  localparam count_t CountMax = '1;

  function automatic count_t saturate(cycle_t value);
    return (|value[CycleBits-1:SlipBits]) ? CountMax : value[SlipBits-1:0];
  endfunction

  // read, update and write back in the next cycle
  logic read;
  logic [FlowBits-1:0] read_flow;
  logic update_q;
  logic [FlowBits-1:0] update_flow_q;
  count_t update_slip_q;
  logic update_nonzero_q;
  logic collided_q;
  slip_word_t collided_data_q;
  slip_word_t read_data;
  slip_word_t current;
  slip_word_t updated;
  logic [SlipBits:0] sum_wide;
  logic table_pending_q;
  logic [FlowBits-1:0] table_flow_q;
  logic table_go;
  logic table_read_q;
  logic zero_pending_q;
  logic [FlowBits-1:0] zero_flow_q;
  logic zero_go;
  logic write;
  logic [FlowBits-1:0] write_flow;
  slip_word_t write_data;

  assign table_go = table_pending_q && !accept_i && !sweep_i;
  assign read = accept_i || table_go;
  assign read_flow = accept_i ? accept_flow_i : table_flow_q;

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH($bits(slip_word_t)),
      .COLLISION_OK(1'b1)
  ) u_slip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_flow),
      .read_data_o (read_data),
      .write_i     (write),
      .write_addr_i(write_flow),
      .write_data_i(write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q        <= 1'b0;
      table_pending_q <= 1'b0;
      table_read_q    <= 1'b0;
      zero_pending_q  <= 1'b0;
    end else begin
      update_q     <= accept_i;
      table_read_q <= table_go;
      if (table_i) begin
        table_pending_q <= 1'b1;
      end else if (table_go) begin
        table_pending_q <= 1'b0;
      end
      if (zero_i) begin
        zero_pending_q <= 1'b1;
      end else if (zero_go) begin
        zero_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    update_flow_q    <= accept_flow_i;
    update_slip_q    <= saturate(accept_slip_i);
    update_nonzero_q <= |accept_slip_i;
    collided_q       <= write && write_flow == read_flow;
    collided_data_q  <= write_data;
    if (table_i) begin
      table_flow_q <= table_flow_i;
    end
    if (zero_i) begin
      zero_flow_q <= zero_flow_i;
    end
  end

  assign current = collided_q ? collided_data_q : read_data;

  always_comb begin
    updated = current;
    if (update_nonzero_q && current.slipped != CountMax) begin
      updated.slipped = current.slipped + 1'b1;
    end
    sum_wide = {1'b0, current.sum} + {1'b0, update_slip_q};
    updated.sum = sum_wide[SlipBits] ? CountMax : sum_wide[SlipBits-1:0];
    if (update_slip_q > current.largest) begin
      updated.largest = update_slip_q;
    end
    if (current.sent != CountMax) begin
      updated.sent = current.sent + 1'b1;
    end
  end

  // The update owns the write port, and a zeroing waits for a free cycle. An accept reported in
  // the cycle after the zero request is of a first beat accepted in the cycle of the write, which
  // is counted before the zeroing, so the zeroing waits for its update as well.
  logic zero_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_new_q <= 1'b0;
    end else begin
      zero_new_q <= zero_i;
    end
  end

  assign zero_go = zero_pending_q && !update_q && !sweep_i && !(zero_new_q && accept_i);

  always_comb begin
    write      = 1'b0;
    write_flow = update_flow_q;
    write_data = updated;
    if (sweep_i) begin
      write      = 1'b1;
      write_flow = sweep_flow_i;
      write_data = '0;
    end else if (update_q) begin
      write = 1'b1;
    end else if (zero_go) begin
      write      = 1'b1;
      write_flow = zero_flow_q;
      write_data = '0;
    end
  end

  assign table_done_o = table_read_q;
  assign table_data_o = current;

  // first beats are at least two cycles apart
  `JTG_ASSERT(AcceptSpacing, accept_i |=> !accept_i)
  `JTG_ASSERT(TableNotBusy, table_i |-> !table_pending_q)
  `JTG_ASSERT(ZeroNotBusy, zero_i |-> !zero_pending_q || zero_go)

endmodule
