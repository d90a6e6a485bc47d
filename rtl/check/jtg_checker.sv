`include "jtg_assert.svh"

module jtg_checker
  import jtg_pkg::*;
  import jtg_checker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned NUM_PORTS = DefaultNumPorts,
    parameter int unsigned FLOWS_PER_PORT = DefaultFlowsPerPort,
    parameter int unsigned WINDOW = DefaultWindow
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  time_word_t   time_i,
    input  logic         record_valid_i,
    input  rx_record_t   record_i,
    input  logic         slow_valid_i,
    input  rx_record_t   slow_record_i,
    output logic         slow_release_o,
    input  table_req_t   table_req_i,
    output table_rsp_t   table_rsp_o,
    output logic         update_valid_o,
    output stat_update_t update_o,
    input  logic         update_hold_i,
    output bank_event_t  bank_event_o,
    output logic         init_done_o
);

  localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT);
  localparam int unsigned StateBits = SeqBits + WINDOW;
  localparam logic [FlowBits-1:0] LastFlow = FlowBits'(FLOWS_PER_PORT - 1);
  localparam logic [TableWaitBits-1:0] WaitLimit = TableWaitBits'(TableWaitLimit);
  localparam order_cycle_t Delay = order_cycle_t'(MergeDelay);

  typedef logic [FlowBits-1:0] flow_index_t;

  typedef struct packed {
    logic [WINDOW-1:0] bitmap;
    seq_t              next;
  } window_state_t;

  // full arrival order, for late detection away from the select path
  typedef struct packed {
    cycle_t cycle;
    port_t  port;
  } arrival_key_t;

  // queues
  logic own_arrival;
  logic own_push;
  logic own_drop;
  logic own_full;
  logic own_pop;
  logic own_head_valid;
  logic own_empty;
  rx_record_t own_head;

  logic slow_full;
  logic slow_pop;
  logic slow_head_valid;
  logic slow_empty;
  rx_record_t slow_head;

  // merge
  logic merge_open_q;
  order_cycle_t now_q;
  order_cycle_t own_age;
  order_cycle_t slow_age;
  logic own_due;
  logic slow_due;
  order_key_t own_key;
  order_key_t slow_key;
  logic own_first;
  logic prefer_own;
  logic record_ready;
  flow_index_t candidate_flow;
  logic candidate_forward;

  // table operations and sweep
  logic table_accept;
  logic table_reject;
  logic op_pending_q;
  logic op_write_q;
  flow_index_t op_index_q;
  seq_t op_next_q;
  logic [TableWaitBits-1:0] op_wait_q;
  logic op_overdue;
  logic sweep_active_q;
  flow_index_t sweep_index_q;

  // slot choice
  logic op_ready;
  logic op_first;
  logic record_go;
  logic op_go;
  logic sweep_go;
  logic take_own;
  logic take_slow;
  logic slot_valid;
  slot_kind_e slot_kind;
  flow_index_t slot_flow;
  rx_record_t slot_record;
  seq_t slot_next;
  logic slot_forward;

  // compare stage
  logic compare_valid_q;
  logic compare_table_q;
  slot_kind_e compare_kind_q;
  flow_index_t compare_flow_q;
  logic compare_forward_q;
  logic class_forward_q;
  rx_record_t compare_record_q;
  seq_t compare_next_q;
  window_state_t state_read;
  window_state_t state_in;
  window_state_t state_out;
  window_state_t result_q;
  class_e window_class;
  seq_t window_next;
  logic [WINDOW-1:0] window_bitmap;
  logic compare_record;
  arrival_key_t compare_key;
  arrival_key_t last_key_q;
  logic last_valid_q;
  logic compare_late;
  stat_update_t compare_update;

  logic late_merge;
  logic [TableDataBits-1:0] read_words;

  // own records wait for their turn in the delay buffer
  assign own_arrival = record_valid_i && !record_i.misdelivered;
  assign own_push = own_arrival && !own_full;
  assign own_drop = own_arrival && own_full;

  jtg_checker_queue #(
      .DEPTH(OwnQueueDepth),
      .WIDTH(RecordBits)
  ) u_own_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (own_push),
      .push_data_i (record_i),
      .full_o      (own_full),
      .pop_i       (own_pop),
      .head_valid_o(own_head_valid),
      .head_data_o (own_head),
      .empty_o     (own_empty)
  );

  // the slow path holds credits for this queue, so it never overflows
  jtg_checker_queue #(
      .DEPTH(SlowQueueDepth),
      .WIDTH(RecordBits)
  ) u_slow_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (slow_valid_i),
      .push_data_i (slow_record_i),
      .full_o      (slow_full),
      .pop_i       (slow_pop),
      .head_valid_o(slow_head_valid),
      .head_data_o (slow_head),
      .empty_o     (slow_empty)
  );

  // the cycle count is kept locally, so no time input sits on the select path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= time_i.cycle[OrderCycleBits-1:0] + 1'b1;
    end
  end

  // The statistics hold is registered here as well, which keeps the wire
  // between the units off the select path. Records merged in the cycle of
  // the register still reach the statistics queue, which has room for them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_open_q <= 1'b1;
    end else begin
      merge_open_q <= !update_hold_i;
    end
  end

  // release order
  // A head is due MergeDelay cycles after its arrival and then goes first
  // when its key is the smaller. A queue that holds a record whose head is
  // still being fetched stops the other queue for that cycle.
  assign own_age = now_q - own_head.arrival_cycle[OrderCycleBits-1:0];
  assign slow_age = now_q - slow_head.arrival_cycle[OrderCycleBits-1:0];
  assign own_due = own_age >= Delay;
  assign slow_due = slow_age >= Delay;
  assign own_key = '{
          cycle: own_head.arrival_cycle[OrderCycleBits-1:0],
          port: own_head.arrival_port
      };
  assign slow_key = '{
          cycle: slow_head.arrival_cycle[OrderCycleBits-1:0],
          port: slow_head.arrival_port
      };
  assign own_first = key_before(own_key, slow_key);

  // The candidate depends on the key compare alone, and due, blocking and the
  // hold only decide whether it goes, which keeps the slot multiplexers one
  // level deep. A held merge leaves its slots to table operations and the sweep.
  assign prefer_own = own_head_valid && (!slow_head_valid || own_first);
  assign record_ready = merge_open_q && (prefer_own ?
      (own_due && (slow_empty || slow_head_valid)) :
      (slow_head_valid && slow_due && (own_empty || own_head_valid)));
  assign candidate_flow = prefer_own ? own_head.flow[FlowBits-1:0] : slow_head.flow[FlowBits-1:0];
  assign candidate_forward = compare_valid_q && (prefer_own ?
      (own_head.flow[FlowBits-1:0] == compare_flow_q) :
      (slow_head.flow[FlowBits-1:0] == compare_flow_q));

  // slot choice
  assign op_overdue = (op_wait_q == WaitLimit);
  assign op_ready = op_pending_q && !sweep_active_q;
  assign op_first = op_ready && op_overdue;
  assign record_go = record_ready && !op_first;
  assign op_go = op_ready && (op_overdue || !record_ready);
  assign sweep_go = sweep_active_q && !record_ready;
  assign take_own = record_go && prefer_own;
  assign take_slow = record_go && !prefer_own;
  assign own_pop = take_own;
  assign slow_pop = take_slow;

  assign slot_valid = record_go || op_go || sweep_go;
  assign slot_record = prefer_own ? own_head : slow_head;
  assign slot_flow = record_go ? candidate_flow : (op_ready ? op_index_q : sweep_index_q);
  assign slot_next = op_ready ? op_next_q : '0;
  assign slot_forward = record_go ? candidate_forward :
      (compare_valid_q && ((op_ready ? op_index_q : sweep_index_q) == compare_flow_q));

  always_comb begin
    if (record_go) begin
      slot_kind = SlotRecord;
    end else if (op_ready && !op_write_q) begin
      slot_kind = SlotRead;
    end else begin
      slot_kind = SlotWrite;
    end
  end

  // table requests
  assign table_accept = table_req_i.valid && (table_req_i.table_id == TableRxFlow);
  assign table_reject = table_req_i.valid && (table_req_i.table_id != TableRxFlow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_pending_q <= 1'b0;
      op_write_q   <= 1'b0;
      op_index_q   <= '0;
      op_next_q    <= '0;
      op_wait_q    <= '0;
    end else begin
      if (table_accept) begin
        op_pending_q <= 1'b1;
        op_write_q   <= table_req_i.write;
        op_index_q   <= table_req_i.index[FlowBits-1:0];
        op_next_q    <= table_req_i.data[SeqBits-1:0];
        op_wait_q    <= '0;
      end else if (op_go) begin
        op_pending_q <= 1'b0;
      end else if (op_pending_q && !sweep_active_q && !op_overdue) begin
        op_wait_q <= op_wait_q + 1'b1;
      end
    end
  end

  // initialization sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_go) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == LastFlow) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_active_q;

  // window state
  // A read of the flow being written in the same cycle returns nothing
  // useful; the compare stage takes the forwarded result instead.
  jtg_ram_1r1w #(
      .DEPTH       (FLOWS_PER_PORT),
      .WIDTH       (StateBits),
      .COLLISION_OK(1'b1)
  ) u_state (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (slot_valid),
      .read_addr_i (slot_flow),
      .read_data_o (state_read),
      .write_i     (compare_valid_q && (compare_kind_q != SlotRead)),
      .write_addr_i(compare_flow_q),
      .write_data_i(state_out)
  );

  // compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_table_q <= 1'b0;
      compare_kind_q  <= SlotRecord;
      compare_flow_q  <= '0;
    end else begin
      compare_valid_q <= slot_valid;
      compare_table_q <= op_go;
      compare_kind_q  <= slot_kind;
      compare_flow_q  <= slot_flow;
    end
  end

  // The forward flag is kept twice. One copy drives the wide state
  // multiplexer and the other only the class pick, so neither is slowed by
  // the other's load.
  always_ff @(posedge clk_i) begin
    if (slot_valid) begin
      compare_forward_q <= slot_forward;
      class_forward_q   <= slot_forward;
      compare_record_q  <= slot_record;
      compare_next_q    <= slot_next;
    end
  end

  assign state_in = compare_forward_q ? result_q : state_read;

  jtg_checker_window #(
      .WINDOW(WINDOW)
  ) u_window (
      .forward_i      (class_forward_q),
      .result_next_i  (result_q.next),
      .result_bitmap_i(result_q.bitmap),
      .read_next_i    (state_read.next),
      .read_bitmap_i  (state_read.bitmap),
      .next_i         (state_in.next),
      .bitmap_i       (state_in.bitmap),
      .seq_i          (compare_record_q.seq),
      .class_o        (window_class),
      .next_o         (window_next),
      .bitmap_o       (window_bitmap)
  );

  always_comb begin
    unique case (compare_kind_q)
      SlotRecord: state_out = '{bitmap: window_bitmap, next: window_next};
      SlotRead: state_out = state_in;
      default: state_out = '{bitmap: '1, next: compare_next_q};
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      result_q <= state_out;
    end
  end

  // late merges
  assign compare_record = compare_valid_q && (compare_kind_q == SlotRecord);
  assign compare_key = '{
          cycle: compare_record_q.arrival_cycle,
          port: compare_record_q.arrival_port
      };
  assign compare_late = last_valid_q && (compare_key < last_key_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_key_q   <= '0;
    end else if (compare_record && !compare_late) begin
      last_valid_q <= 1'b1;
      last_key_q   <= compare_key;
    end
  end

  // statistics update, lost counted a stage later
  always_comb begin
    compare_update = '{
        flow : compare_record_q.flow,
        cls: window_class,
        lost: '0,
        length: compare_record_q.length,
        latency: compare_record_q.latency,
        latency_valid: compare_record_q.latency_valid,
        bit_errors: compare_record_q.bit_errors,
        misdelivered: compare_record_q.misdelivered,
        arrival_cycle: compare_record_q.arrival_cycle
    };
  end

  jtg_checker_lost #(
      .WINDOW(WINDOW)
  ) u_lost (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (compare_record),
      .update_i      (compare_update),
      .late_i        (compare_late),
      .seq_i         (compare_record_q.seq),
      .next_i        (state_in.next),
      .bitmap_i      (state_in.bitmap),
      .update_valid_o(update_valid_o),
      .update_o      (update_o),
      .late_o        (late_merge)
  );

  // table response
  always_comb begin
    read_words = '0;
    read_words[SeqBits-1:0] = state_in.next;
    read_words[AxilDataBits+:WINDOW] = state_in.bitmap;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_rsp_o <= '0;
    end else begin
      table_rsp_o.done  <= table_reject || compare_table_q;
      table_rsp_o.error <= table_reject;
      if (compare_table_q && (compare_kind_q == SlotRead)) begin
        table_rsp_o.data <= read_words;
      end
    end
  end

  // events and credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_event_o   <= '0;
      slow_release_o <= 1'b0;
    end else begin
      bank_event_o.overrun    <= overrun_count_t'(own_drop);
      bank_event_o.late_merge <= late_merge;
      slow_release_o          <= slow_pop;
    end
  end

  // only the cycle counter is used
  logic unused_inputs;
  assign unused_inputs = ^{time_i.epoch, time_i.now, time_i.cycle[CycleBits-1:OrderCycleBits],
                           table_req_i.index[TableIndexBits-1:FlowBits],
                           table_req_i.data[TableDataBits-1:SeqBits], compare_record_q.crc_ok,
                           compare_record_q.stale, slow_full};

  // parameters
  `JTG_ASSERT_STATIC(FlowsPowerOfTwo, FLOWS_PER_PORT == (1 << FlowBits))
  `JTG_ASSERT_STATIC(WindowPowerOfTwo, WINDOW == (1 << $clog2(WINDOW)))
  `JTG_ASSERT_STATIC(WindowInRange, WINDOW >= 2 && WINDOW <= MaxWindow)
  `JTG_ASSERT_STATIC(PortInRange, PORT < NUM_PORTS)

  // inputs
`ifndef SYNTHESIS
  logic own_bank;
  logic slow_bank;
  logic own_young;
  logic same_flow_again;

  assign own_bank = (32'(record_i.flow >> FlowBits) == PORT) && (32'(record_i.arrival_port) == PORT);
  assign slow_bank = (32'(slow_record_i.flow >> FlowBits) == PORT) && slow_record_i.misdelivered;
  assign own_young = (time_i.cycle - record_i.arrival_cycle) < cycle_t'(MergeDelay);
  logic previous_valid_q;
  flow_index_t previous_flow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_flow_q  <= '0;
    end else begin
      previous_valid_q <= compare_valid_q;
      previous_flow_q  <= compare_flow_q;
    end
  end

  assign same_flow_again = compare_valid_q && previous_valid_q && (compare_flow_q == previous_flow_q);
`endif

  `JTG_ASSERT(OwnRecordsOwnBank, own_arrival |-> own_bank)
  `JTG_ASSERT(OwnRecordsInTime, own_arrival |-> own_young)
  `JTG_ASSERT(SlowRecordsThisBank, slow_valid_i |-> slow_bank)
  `JTG_ASSERT(SlowQueueWithinCredit, slow_valid_i |-> !slow_full)
  `JTG_ASSERT(OneTableOperation, table_req_i.valid |-> !op_pending_q)
  `JTG_ASSERT(TableResponseOnce, table_rsp_o.done |-> !op_pending_q)

  // slots and order
  `JTG_ASSERT(OneSlotPerCycle, $onehot0({take_own, take_slow, op_go, sweep_go}))
  `JTG_ASSERT(OverdueOperationServed, op_first |-> op_go)
  `JTG_ASSERT(OwnNeverLate, compare_record && !compare_record_q.misdelivered |-> !compare_late)
  `JTG_ASSERT(ForwardCopiesAgree, compare_valid_q |-> class_forward_q == compare_forward_q)
  `JTG_ASSERT(ForwardWhenFlowInFlight, same_flow_again |-> compare_forward_q)
  `JTG_ASSERT(StateKnown, compare_valid_q && compare_kind_q != SlotWrite |-> !$isunknown(state_in))
  `JTG_ASSERT(SweepBeforeTraffic, sweep_active_q |-> !record_ready)
  `JTG_ASSERT(NoMergeWhileHeld, !merge_open_q |-> !(take_own || take_slow))

endmodule
