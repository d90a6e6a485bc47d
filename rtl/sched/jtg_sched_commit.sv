`include "jtg_assert.svh"

module jtg_sched_commit
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter logic [15:0] FLOW_BASE = '0,
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         running_i,
    // credit manager
    input  logic         [NumChannels-1:0]               credit_ok_i,
    input  logic                                         quiesce_i,
    output logic                                         consume_valid_o,
    output channel_t                                     consume_channel_o,
    // selection record
    input  logic                                         sel_valid_i,
    input  channel_t                                     sel_channel_i,
    input  logic         [   FlowBits-1:0]               sel_flow_i,
    input  cycle_t                                       sel_due_i,
    input  logic         [NumChannels-1:0]               sel_wheel_i,
    input  logic         [NumChannels-1:0]               sel_late_i,
    input  logic                                         sel_drop_i,
    input  logic                                         sel_purge_i,
    input  logic                                         stale_i,
    // commit of this cycle: any, a choice and a drop, the queue heads it takes, and a drop in
    // the last cycle
    output logic                                         commit_o,
    output logic                                         choose_o,
    output logic                                         drop_o,
    output logic                                         dropped_o,
    output logic         [NumChannels-1:0]               pop_wheel_o,
    output logic         [NumChannels-1:0]               pop_late_o,
    // builder
    output logic                                         desc_valid_o,
    output desc_commit_t                                 desc_o,
    output desc_store_t                                  desc_store_o,
    input  logic                                         desc_ready_i,
    output tx_event_t                                    tx_event_o,
    // cell store write at the end of F1
    input  logic                                         store_write_i,
    input  logic         [   FlowBits-1:0]               store_flow_i,
    input  cell_info_t                                   store_info_i,
    // due store, written at placement and read by a queue's refill
    input  logic                                         place_i,
    input  logic         [   FlowBits-1:0]               place_flow_i,
    input  cycle_t                                       place_due_i,
    input  logic         [NumChannels-1:0]               refill_i,
    input  logic         [NumChannels-1:0][FlowBits-1:0] refill_flow_i,
    output logic         [   FlowBits-1:0]               refill_read_flow_o,
    input  logic         [   FlowBits-1:0]               refill_next_i,
    output cycle_t                                       refill_due_o,
    // late-queue links of the moves, by holding item
    input  logic         [  HoldItems-1:0]               move_item_i,
    input  logic         [  HoldItems-1:0][FlowBits-1:0] item_flow_i,
    input  channel_t     [  HoldItems-1:0]               item_channel_i,
    input  logic         [NumChannels-1:0]               late_link_i,
    input  logic         [NumChannels-1:0][FlowBits-1:0] late_tail_i,
    output logic         [  HoldItems-1:0]               move_link_o,
    output logic         [  HoldItems-1:0][FlowBits-1:0] move_link_flow_o,
    output logic         [  HoldItems-1:0][FlowBits-1:0] move_link_next_o
);

  // A choice never follows a choice. A drop selection needs only the run, so its commit is
  // known from registers.
  logic chose_q;
  logic commit_open;
  logic drop;
  logic choose;
  logic commit;

  assign commit_open = sel_valid_i && running_i && !sel_drop_i && !quiesce_i && !chose_q;
  assign drop        = sel_valid_i && running_i && sel_drop_i;
  assign choose      = commit_open && desc_ready_i;
  assign commit      = choose || drop;
  assign commit_o    = commit;
  assign choose_o    = choose;
  assign drop_o      = drop;
  assign dropped_o   = tx_event_o.dropped;
  assign pop_wheel_o = commit ? sel_wheel_i : '0;
  assign pop_late_o  = commit ? sel_late_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chose_q    <= 1'b0;
      tx_event_o <= '0;
    end else begin
      chose_q            <= choose;
      tx_event_o.dropped <= commit && stale_i;
    end
  end

  // a stale cell is dropped at the commit without a credit
  assign desc_valid_o = commit_open && !stale_i;
  assign consume_valid_o = commit && !stale_i;
  assign consume_channel_o = sel_channel_i;

  assign desc_o = '{flow : FLOW_BASE | 16'(sel_flow_i), channel: sel_channel_i, due: sel_due_i};

  // cell store, read for the committed cell
  cell_info_t store_data;

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH($bits(cell_info_t))
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (consume_valid_o),
      .read_addr_i (sel_flow_i),
      .read_data_o (store_data),
      .write_i     (store_write_i),
      .write_addr_i(store_flow_i),
      .write_data_i(store_info_i)
  );

  assign desc_store_o = '{tag: store_data.tag, length: store_data.length, seq: store_data.seq};

  // Due store and the next pointer after the refilled second. The pointer is read for the
  // channel that the selection names in every cycle, and the commit only enables the due read.
  logic refill_any;
  logic [NumChannels-1:0] sel_any;

  assign refill_any = |refill_i;
  assign sel_any    = sel_wheel_i | sel_late_i;

  logic [FlowBits-1:0] named_second;

  always_comb begin
    named_second = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (sel_any[channel]) begin
        named_second = refill_flow_i[channel];
      end
    end
  end

  // a purge behind the head reads the purged cell's own pointer
  assign refill_read_flow_o = (sel_any != '0) ? named_second : sel_flow_i;

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH(CycleBits)
  ) u_due (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (refill_any),
      .read_addr_i (refill_next_i),
      .read_data_o (refill_due_o),
      .write_i     (place_i),
      .write_addr_i(place_flow_i),
      .write_data_i(place_due_i)
  );

  // a move appends to its channel's late queue, at most one mover a channel
  for (genvar index = 0; index < HoldItems; index++) begin : g_move_link
    assign move_link_o[index]      = move_item_i[index] && late_link_i[item_channel_i[index]];
    assign move_link_flow_o[index] = late_tail_i[item_channel_i[index]];
    assign move_link_next_o[index] = item_flow_i[index];
  end

  `JTG_ASSERT(ConsumeWithCredit, consume_valid_o |-> credit_ok_i[consume_channel_o])
  `JTG_ASSERT(DropWithoutCredit, commit && !credit_ok_i[sel_channel_i] |-> stale_i)
  `JTG_ASSERT(NoChoiceWhenQuiesced, quiesce_i |-> !consume_valid_o)
  `JTG_ASSERT(BuilderBusyAfterChoice, consume_valid_o |=> !desc_ready_i)
  `JTG_ASSERT(RefillOnCommit, !commit |-> refill_i == '0)
  `JTG_ASSERT(RefillOfSelected, commit && !(sel_purge_i && sel_any == '0) |-> (refill_i & ~sel_any) == '0)
  `JTG_ASSERT(DropIsStale, drop |-> stale_i)
  `JTG_ASSERT(PurgeIsDrop, sel_valid_i && sel_purge_i |-> sel_drop_i)
  `JTG_ASSERT_KNOWN(DescValidKnown, desc_valid_o)

endmodule
