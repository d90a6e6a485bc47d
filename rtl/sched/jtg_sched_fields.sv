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
    // formation slot of this cycle, the committed cell's due
    input  logic         [     FlowBits-1:0] flow_i,
    input  form_mode_e                       mode_i,
    input  cycle_t                           commit_due_i,
    input  logic         [             31:0] start_seed_i,
    input  channel_t                         start_channel_i,
    // flow write performed in this cycle
    input  logic                             table_write_i,
    input  logic         [     FlowBits-1:0] table_flow_i,
    input  logic         [             31:0] table_seed_i,
    input  channel_t                         table_channel_i,
    input  logic         [  ProfileBits-1:0] table_profile_i,
    // fields of the cell formed in F1
    input  logic                             write_i,
    input  logic         [     FlowBits-1:0] write_flow_i,
    input  form_fields_t                     write_fields_i,
    // fields of the formation slot's flow
    input  logic         [   GapIntBits-1:0] spread_i,
    output delta_t                           delta_o,
    output logic                             paced_o,
    output cycle_t                           paced_due_o,
    output cycle_t                           due_o,
    output channel_t                         channel_o,
    output logic         [  ProfileBits-1:0] profile_o,
    output spread_part_t                     part_low_o,
    output spread_part_t                     part_high_o
);

  // per-flow formation fields in flops, read with the committed flow
  form_fields_t fields_q[FLOWS_PER_PORT];
  logic [ProfileBits-1:0] profile_q[FLOWS_PER_PORT];

  // a written entry restarts the xorshift state from its seed
  half_t table_half;
  logic table_hit;

  assign table_half = next_half(seed_state(table_seed_i));
  assign table_hit  = table_write_i && table_flow_i == flow_i;

  // commit-cycle reads, forwarded from a flow write in this cycle
  delta_t delta;
  half_t half;
  logic [BeatCountBits-1:0] beats;
  logic paced;

  always_comb begin
    delta     = fields_q[flow_i].delta;
    half      = fields_q[flow_i].half;
    beats     = fields_q[flow_i].beats;
    paced     = fields_q[flow_i].paced;
    channel_o = fields_q[flow_i].channel;
    profile_o = profile_q[flow_i];
    if (table_hit) begin
      half      = table_half;
      channel_o = table_channel_i;
      profile_o = table_profile_i;
    end else if (mode_i == FormStart) begin
      half      = next_half(seed_state(start_seed_i));
      channel_o = start_channel_i;
    end
  end

  // The paced successor starts at c + 2 or when the port is free, c + max(2, free_beats). The
  // wait and the beat count add into the low bits of the run cycle, and a carry out of them
  // takes the upper bits of a copy 64 cycles ahead.
  cycle_t paced_base;
  cycle_t paced_upper_base;
  logic [BeatCountBits-1:0] paced_wait;
  logic [6:0] paced_low;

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

  always_comb begin
    paced_wait = (free_beats_i > BeatCountBits'(PlacementDelay)) ? free_beats_i :
        BeatCountBits'(PlacementDelay);
    paced_low = {1'b0, paced_base[5:0]} + 7'(paced_wait) + 7'(beats);
    paced_due_o = paced_low[6] ? {paced_upper_base[CycleBits-1:6], paced_low[5:0]} :
        {paced_base[CycleBits-1:6], paced_low[5:0]};
    due_o = commit_due_i + cycle_t'(delta);
    if (mode_i == FormDrop) begin
      due_o = commit_due_i;
    end else if (paced) begin
      due_o = paced_due_o;
    end
  end

  assign delta_o = delta;
  assign paced_o = paced;

  // two 8x16 partial products of the random spread
  assign part_low_o = half * spread_i[7:0];
  assign part_high_o = half * spread_i[15:8];

  // a flow write takes the restarted xorshift half and the new channel
  for (genvar flow = 0; flow < FLOWS_PER_PORT; flow ++) begin : g_fields
    always_ff @(posedge clk_i) begin
      if (table_write_i && table_flow_i == FlowBits'(flow)) begin
        fields_q[flow].half    <= table_half;
        fields_q[flow].channel <= table_channel_i;
      end else if (write_i && write_flow_i == FlowBits'(flow)) begin
        fields_q[flow] <= write_fields_i;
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

  `JTG_ASSERT(PacedUpperInStep, paced_upper_base == paced_base + cycle_t'(64))

  // a formed cell has at least two beats, so a paced successor is due c + 4 or later
  `JTG_ASSERT(WrittenBeats, write_i |-> write_fields_i.beats >= BeatCountBits'(2))

endmodule
