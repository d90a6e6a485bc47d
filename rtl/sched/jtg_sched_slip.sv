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
  localparam int unsigned CopyBits = 8;
  localparam int unsigned Copies = $bits(slip_word_t) / CopyBits;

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
  logic [Copies-2:0] collided_copy_q;
  logic [Copies-1:0] collided_select;
  slip_word_t collided_data_q;
  slip_word_t read_data;
  slip_word_t current;
  slip_word_t updated;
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
    collided_copy_q  <= {(Copies - 1) {write && write_flow == read_flow}};
    collided_data_q  <= write_data;
    if (table_i) begin
      table_flow_q <= table_flow_i;
    end
    if (zero_i) begin
      zero_flow_q <= zero_flow_i;
    end
  end

  // Both sources of the word are updated and the collision copies pick one at the end, so the
  // select and its fan-out stay out of the adders.
  slip_word_t [1:0] source;
  slip_word_t [1:0] source_updated;

  assign source[0] = collided_data_q;
  assign source[1] = read_data;

  // One Kogge-Stone network for each field and the compare. The sum (0) and the compare (1)
  // carry generate and propagate, the sent (2) and slipped (3) increments only the and of the
  // bits below. The nodes are kept because synthesis would otherwise fold a network back into
  // a ripple chain wherever its estimate shows time to spare.
  localparam int unsigned Levels = $clog2(SlipBits);
  localparam int unsigned Networks = 4;

  for (genvar side = 0; side < 2; side++) begin : g_source
    count_t [Networks-1:0] input_generate;
    count_t [Networks-1:0] input_propagate;
    count_t [Networks-1:0] scan_generate;
    count_t [Networks-1:0] scan_propagate;
    count_t sum_carry;
    count_t sent_carry;
    count_t slipped_carry;
    logic unused_scan;

    assign input_generate[0]  = source[side].sum & update_slip_q;
    assign input_propagate[0] = source[side].sum ^ update_slip_q;
    assign input_generate[1]  = update_slip_q & ~source[side].largest;
    assign input_propagate[1] = ~(update_slip_q ^ source[side].largest);
    assign input_generate[2]  = '0;
    assign input_propagate[2] = source[side].sent;
    assign input_generate[3]  = '0;
    assign input_propagate[3] = source[side].slipped;

    for (genvar network = 0; network < Networks; network++) begin : g_network
      for (genvar level = 0; level < Levels; level++) begin : g_level
        localparam int unsigned Span = 1 << level;

        count_t below_generate;
        count_t below_propagate;
        count_t level_generate;
        count_t level_propagate;

        if (level == 0) begin : g_first
          assign below_generate  = input_generate[network];
          assign below_propagate = input_propagate[network];
        end else begin : g_next
          assign below_generate  = g_level[level-1].level_generate;
          assign below_propagate = g_level[level-1].level_propagate;
        end

        for (genvar position = 0; position < SlipBits; position++) begin : g_position
          // the compare needs only the tree under its top bit
          localparam bit Used = network != 1 || (SlipBits - 1 - position) % (2 * Span) == 0;

          if (position < Span || !Used) begin : g_pass
            assign level_generate[position]  = below_generate[position];
            assign level_propagate[position] = below_propagate[position];
          end else if (network < 2) begin : g_carry
            (* keep *) logic node_generate;
            (* keep *) logic node_propagate;

            assign node_generate = below_generate[position]
                | (below_propagate[position] & below_generate[position-Span]);
            assign node_propagate = below_propagate[position] & below_propagate[position-Span];
            assign level_generate[position]  = node_generate;
            assign level_propagate[position] = node_propagate;
          end else begin : g_all
            (* keep *) logic node_propagate;

            assign node_propagate = below_propagate[position] & below_propagate[position-Span];
            assign level_generate[position]  = below_generate[position];
            assign level_propagate[position] = node_propagate;
          end
        end
      end

      assign scan_generate[network]  = g_level[Levels-1].level_generate;
      assign scan_propagate[network] = g_level[Levels-1].level_propagate;
    end

    assign sum_carry     = scan_generate[0] << 1;
    assign sent_carry    = (scan_propagate[2] << 1) | count_t'(1);
    assign slipped_carry = ((scan_propagate[3] << 1) | count_t'(1))
                           & {SlipBits{update_nonzero_q}};

    // a carry out saturates
    assign source_updated[side].slipped = (source[side].slipped ^ slipped_carry)
        | {SlipBits{update_nonzero_q && scan_propagate[3][SlipBits-1]}};
    assign source_updated[side].sum = (input_propagate[0] ^ sum_carry)
        | {SlipBits{scan_generate[0][SlipBits-1]}};
    assign source_updated[side].largest = scan_generate[1][SlipBits-1] ? update_slip_q
                                                                       : source[side].largest;
    assign source_updated[side].sent = (source[side].sent ^ sent_carry)
        | {SlipBits{scan_propagate[2][SlipBits-1]}};

    // the networks' other outputs
    assign unused_scan = ^{scan_generate, scan_propagate};
  end

  // collision select, each copy for one group of bits
  assign collided_select = {collided_copy_q, collided_q};

  always_comb begin
    for (int bit_index = 0; bit_index < $bits(slip_word_t); bit_index++) begin
      current[bit_index] = collided_select[bit_index/CopyBits] ? collided_data_q[bit_index]
                                                               : read_data[bit_index];
      updated[bit_index] = collided_select[bit_index/CopyBits] ? source_updated[0][bit_index]
                                                               : source_updated[1][bit_index];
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
  `JTG_ASSERT(CollidedCopies, collided_copy_q == {(Copies - 1) {collided_q}})
  `JTG_ASSERT(ZeroNotBusy, zero_i |-> !zero_pending_q || zero_go)

endmodule
