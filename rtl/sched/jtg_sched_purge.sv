`include "jtg_assert.svh"

module jtg_sched_purge
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         start_i,
    input  logic                                         clear_i,
    // flow write performed in this cycle
    input  logic                                         write_i,
    input  logic         [   FlowBits-1:0]               write_flow_i,
    // due copy, written at placement
    input  logic                                         place_i,
    input  logic         [   FlowBits-1:0]               place_flow_i,
    input  cycle_t                                       place_due_i,
    // the classified flow, its stale bit and the entry whose live link names it
    output logic         [   FlowBits-1:0]               flow_o,
    input  logic                                         stale_i,
    input  logic                                         linked_i,
    input  logic         [   FlowBits-1:0]               prev_i,
    // queue heads and seconds as this cycle finds them
    input  logic         [NumChannels-1:0]               wheel_valid_i,
    input  logic         [NumChannels-1:0][FlowBits-1:0] wheel_flow_i,
    input  logic         [NumChannels-1:0]               late_valid_i,
    input  logic         [NumChannels-1:0][FlowBits-1:0] late_flow_i,
    input  logic         [NumChannels-1:0]               wheel_second_valid_i,
    input  logic         [NumChannels-1:0][FlowBits-1:0] wheel_second_flow_i,
    input  logic         [NumChannels-1:0]               late_second_valid_i,
    input  logic         [NumChannels-1:0][FlowBits-1:0] late_second_flow_i,
    // the registered selection and the drop commit of this cycle
    input  logic         [NumChannels-1:0]               sel_wheel_i,
    input  logic         [NumChannels-1:0]               sel_late_i,
    input  logic                                         drop_commit_i,
    // candidate for a purge in the next cycle, after a choice of this cycle or without one
    output logic                                         after_choice_o,
    output logic                                         without_choice_o,
    output logic         [   FlowBits-1:0]               cand_flow_o,
    output cycle_t                                       cand_due_o,
    output logic         [   FlowBits-1:0]               cand_prev_o,
    output logic         [NumChannels-1:0]               cand_wheel_o,
    output logic         [NumChannels-1:0]               cand_late_o,
    output channel_t                                     cand_channel_o,
    // the select stage keeps the candidate for the next cycle
    input  logic                                         hold_i
);

  // run cycle, for the due test
  cycle_t now;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          ('0)
  ) u_now (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(now)
  );

  // read stage: the written flow, else the sweep
  logic write_q;
  logic [FlowBits-1:0] write_flow_q;
  logic [FlowBits-1:0] sweep_q;
  logic [FlowBits-1:0] read_flow;

  assign read_flow = write_q ? write_flow_q : sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      sweep_q <= '0;
    end else if (clear_i) begin
      write_q <= 1'b0;
      sweep_q <= start_i ? '0 : sweep_q;
    end else begin
      write_q <= write_i;
      if (start_i) begin
        sweep_q <= '0;
      end else if (!write_q && !hold_i) begin
        sweep_q <= sweep_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_flow_q <= write_flow_i;
  end

  // due copy, with the placement of the read cycle forwarded
  cycle_t read_due;
  logic forward_q;
  cycle_t forward_due_q;

  jtg_ram_1r1w #(
      .DEPTH       (FLOWS_PER_PORT),
      .WIDTH       (CycleBits),
      .COLLISION_OK(1'b1)
  ) u_due (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (1'b1),
      .read_addr_i (read_flow),
      .read_data_o (read_due),
      .write_i     (place_i),
      .write_addr_i(place_flow_i),
      .write_data_i(place_due_i)
  );

  // classify stage: the flow read in the last cycle, or the held one with its due
  logic class_valid_q;
  logic held_q;
  logic [FlowBits-1:0] class_flow_q;
  cycle_t held_due_q;
  cycle_t class_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q <= 1'b0;
      held_q        <= 1'b0;
      class_flow_q  <= '0;
    end else if (clear_i) begin
      class_valid_q <= 1'b0;
      held_q        <= 1'b0;
    end else begin
      class_valid_q <= 1'b1;
      held_q        <= hold_i && !write_q;
      if (write_q || !hold_i) begin
        class_flow_q <= read_flow;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    forward_q     <= place_i && place_flow_i == read_flow;
    forward_due_q <= place_due_i;
    held_due_q    <= class_due;
  end

  assign class_due = held_q ? held_due_q : forward_q ? forward_due_q : read_due;
  assign flow_o    = class_flow_q;

  // a stale cell due by now with a cell before it, or at the head of a queue
  logic [NumChannels-1:0] wheel_head;
  logic [NumChannels-1:0] late_head;
  logic [NumChannels-1:0] wheel_second;
  logic [NumChannels-1:0] late_second;
  logic queued;
  logic taken;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      wheel_head[channel] = wheel_valid_i[channel] && wheel_flow_i[channel] == class_flow_q;
      late_head[channel] = late_valid_i[channel] && late_flow_i[channel] == class_flow_q;
      wheel_second[channel] = wheel_second_valid_i[channel] &&
          wheel_second_flow_i[channel] == class_flow_q;
      late_second[channel] = late_second_valid_i[channel] &&
          late_second_flow_i[channel] == class_flow_q;
    end
  end

  // the queue that the selection pops loses the cell, or makes it its head
  assign queued = linked_i || wheel_second != '0 || late_second != '0 || wheel_head != '0 ||
      late_head != '0;
  assign taken = ((sel_wheel_i & (wheel_head | wheel_second)) != '0) ||
      ((sel_late_i & (late_head | late_second)) != '0);

  logic candidate;

  assign candidate        = class_valid_q && stale_i && cycle_le(class_due, now) && queued;
  assign after_choice_o   = candidate && !taken;
  assign without_choice_o = candidate && !(drop_commit_i && taken);

  always_comb begin
    cand_channel_o = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (wheel_head[channel] || late_head[channel]) begin
        cand_channel_o = channel_t'(channel);
      end
    end
  end

  assign cand_flow_o  = class_flow_q;
  assign cand_due_o   = class_due;
  assign cand_prev_o  = prev_i;
  assign cand_wheel_o = wheel_head;
  assign cand_late_o  = late_head;

  `JTG_ASSERT(HeadOnce, $onehot0({wheel_head, late_head}))
  `JTG_ASSERT(HeadHasNoLink, (wheel_head != '0 || late_head != '0) |-> !linked_i)
  `JTG_ASSERT(HoldsCandidate, hold_i |-> candidate)

endmodule
