`include "jtg_assert.svh"

module jtg_sched_fields
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             sweep_i,
    input  logic         [     FlowBits-1:0] sweep_flow_i,
    input  logic                             start_i,
    input  logic         [BeatCountBits-1:0] free_beats_i,
    // the selection's flow, its copies for the parts of the array read, its due, and the flow
    // whose profile number is read
    input  logic         [     FlowBits-1:0] flow_i,
    input  logic         [FieldReads-1:0][FlowBits-1:0] read_flow_i,
    input  cycle_t                           commit_due_i,
    input  logic         [     FlowBits-1:0] profile_flow_i,
    // flow write performed in this cycle
    input  logic                             table_write_i,
    input  logic         [     FlowBits-1:0] table_flow_i,
    input  half_t                            table_half_i,
    input  channel_t                         table_channel_i,
    input  logic         [  ProfileBits-1:0] table_profile_i,
    // fields of the cell in F2
    input  logic                             write_i,
    input  logic         [     FlowBits-1:0] write_flow_i,
    input  logic         [     FlowBits-1:0] forward_flow_i,
    input  form_fields_t                     write_fields_i,
    // fields of the selection's flow, and the due of its successor
    output delta_t                           delta_o,
    output half_t                            half_o,
    output logic                             paced_o,
    output cycle_t                           paced_due_o,
    output cycle_t                           due_o,
    output channel_t                         channel_o,
    output logic         [  ProfileBits-1:0] profile_o
);

  // per-flow formation fields in flops, read with the selection's flow
  form_fields_t fields_q[FLOWS_PER_PORT];
  logic [ProfileBits-1:0] profile_q[FLOWS_PER_PORT];

  // Both flows of each forward are registers, so the compares run beside the reads. A write
  // of this cycle takes the half and channel from F2. The write forward compares its own copy of
  // the F2 flow, away from the write decode's fanout.
  logic table_hit;
  logic profile_hit;
  logic write_hit;

  assign table_hit   = table_write_i && table_flow_i == flow_i;
  assign profile_hit = table_write_i && table_flow_i == profile_flow_i;
  assign write_hit   = write_i && forward_flow_i == flow_i;

  // Each part of the array read takes its own copy of the flow register, so no register or
  // decode net drives the whole array. Each half of the deltas is read with the low bits of its
  // copy and gated by the top bit.
  form_fields_t stored;
  delta_t [1:0] stored_delta;

  for (genvar part = 0; part < 2; part++) begin : g_delta_read
    logic [FlowBits-1:0] flow;

    assign flow = read_flow_i[FieldReadDelta+part];
    assign stored_delta[part] = (flow[FlowBits-1] == 1'(part)) ?
        fields_q[{1'(part), flow[FlowBits-2:0]}].delta : '0;
  end

  always_comb begin
    stored.delta   = stored_delta[0] | stored_delta[1];
    stored.beats   = fields_q[read_flow_i[FieldReadBeats]].beats;
    stored.paced   = fields_q[read_flow_i[FieldReadBeats]].paced;
    stored.half    = fields_q[read_flow_i[FieldReadHalf]].half;
    stored.channel = fields_q[read_flow_i[FieldReadHalf]].channel;
  end

  form_fields_t fields;
  logic [BeatCountBits-1:0] beats;

  always_comb begin
    fields = write_hit ? write_fields_i : stored;
    if (table_hit) begin
      fields.half    = table_half_i;
      fields.channel = table_channel_i;
    end
    profile_o = profile_hit ? table_profile_i : profile_q[profile_flow_i];
  end

  assign delta_o   = fields.delta;
  assign half_o    = fields.half;
  assign beats     = fields.beats;
  assign paced_o   = fields.paced;
  assign channel_o = fields.channel;

  // The paced successor starts at c + 2 or when the port is free, c + max(2, free_beats). The
  // wait and the beat count add into the low bits of the run cycle, and a carry out of them
  // takes the upper bits of a copy 64 cycles ahead.
  cycle_t paced_base;
  cycle_t paced_upper_base;
  logic [BeatCountBits-1:0] paced_wait;
  logic [5:0] paced_low;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          ('0)
  ) u_paced_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(paced_base)
  );

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(64))
  ) u_paced_upper_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(paced_upper_base)
  );

  // The delta adds into the low bits of the committed due, and its carry picks the upper bits
  // or their increment, which is formed beside the array read.
  delta_t due_low;
  logic due_carry;
  logic [CycleBits-DeltaBits-1:0] due_upper;

  jtg_prefix_adder #(
      .WIDTH(DeltaBits)
  ) u_due_low (
      .a_i    (commit_due_i[DeltaBits-1:0]),
      .b_i    (fields.delta),
      .carry_i(1'b0),
      .sum_o  (due_low),
      .carry_o(due_carry)
  );

  assign due_upper = due_carry ? commit_due_i[CycleBits-1:DeltaBits] + 1'b1 :
      commit_due_i[CycleBits-1:DeltaBits];

  // The carry out of the low bits is found beside their sum, as a compare of the beats with
  // what the wait leaves to the next multiple of 64. That distance is negative when the wait
  // alone carries.
  logic [5:0] paced_start;
  logic [6:0] paced_reach;
  logic [6:0] paced_need;
  logic paced_carry;

  always_comb begin
    paced_wait = (free_beats_i > BeatCountBits'(PlacementDelay)) ? free_beats_i :
        BeatCountBits'(PlacementDelay);
    paced_start = paced_base[5:0] + 6'(paced_wait);
    paced_reach = 7'd64 - {1'b0, paced_base[5:0]};
    paced_need = paced_reach - 7'(paced_wait);
    paced_carry = paced_need[6] || 7'(beats) >= paced_need;
    paced_low = paced_start + 6'(beats);
    paced_due_o = paced_carry ? {paced_upper_base[CycleBits-1:6], paced_low} :
        {paced_base[CycleBits-1:6], paced_low};
    due_o = fields.paced ? paced_due_o : {due_upper, due_low};
  end

  // a flow write takes the restarted xorshift half and the new channel
  for (genvar flow = 0; flow < FLOWS_PER_PORT; flow ++) begin : g_fields
    always_ff @(posedge clk_i) begin
      if (table_write_i && table_flow_i == FlowBits'(flow)) begin
        fields_q[flow].half    <= table_half_i;
        fields_q[flow].channel <= table_channel_i;
      end else if (write_i && write_flow_i == FlowBits'(flow)) begin
        fields_q[flow].half    <= write_fields_i.half;
        fields_q[flow].channel <= write_fields_i.channel;
      end
      if (write_i && write_flow_i == FlowBits'(flow)) begin
        fields_q[flow].delta <= write_fields_i.delta;
        fields_q[flow].beats <= write_fields_i.beats;
        fields_q[flow].paced <= write_fields_i.paced;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_write_i) begin
      profile_q[table_flow_i] <= table_profile_i;
    end else if (sweep_i) begin
      profile_q[sweep_flow_i] <= '0;
    end
  end

  `JTG_ASSERT(ForwardFlowCopy, write_i |-> forward_flow_i == write_flow_i)
  `JTG_ASSERT(ReadFlowCopies, read_flow_i == {FieldReads{flow_i}})
  `JTG_ASSERT(PacedUpperInStep, paced_upper_base == paced_base + cycle_t'(64))

  // a formed cell has at least two beats, so a paced successor is due c + 4 or later
  `JTG_ASSERT(WrittenBeats, write_i |-> write_fields_i.beats >= BeatCountBits'(2))

endmodule
