`include "jtg_assert.svh"

module jtg_sched_queue
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    // slot list from the scanner
    input  logic                      merge_i,
    input  logic       [FlowBits-1:0] merge_head_i,
    input  logic       [FlowBits-1:0] merge_tail_i,
    input  cycle_t                    merge_due_i,
    // holding set cell moving to the late queue
    input  logic                      move_i,
    input  logic       [FlowBits-1:0] move_flow_i,
    input  cell_word_t                move_word_i,
    // heads taken by the choice
    input  logic                      pop_wheel_i,
    input  logic                      pop_late_i,
    // cell store of the flows of this channel
    input  logic                      store_i,
    input  logic       [FlowBits-1:0] store_flow_i,
    input  cell_word_t                store_word_i,
    // next pointer of a popped head, read in the following cycle
    output logic                      refill_o,
    output logic       [FlowBits-1:0] refill_flow_o,
    input  logic       [FlowBits-1:0] refill_next_i,
    // heads, complete in the cycle they are shown
    output logic                      wheel_valid_o,
    output logic       [FlowBits-1:0] wheel_flow_o,
    output cell_word_t                wheel_word_o,
    output logic                      wheel_busy_o,
    output logic                      late_valid_o,
    output logic       [FlowBits-1:0] late_flow_o,
    output cell_word_t                late_word_o,
    output logic                      late_busy_o,
    // next pointer writes
    output logic                      link_wheel_o,
    output logic       [FlowBits-1:0] link_wheel_flow_o,
    output logic       [FlowBits-1:0] link_wheel_next_o,
    output logic                      link_late_o,
    output logic       [FlowBits-1:0] link_late_flow_o,
    output logic       [FlowBits-1:0] link_late_next_o
);

  typedef struct packed {
    logic                      busy;
    logic                      refill;
    logic                      due_known;
    logic                      info_known;
    logic [FlowBits-1:0] flow;
    logic [FlowBits-1:0]       tail;
    cell_word_t                word;
  } queue_t;

  queue_t wheel_q;
  queue_t wheel_d;
  queue_t late_q;
  queue_t late_d;

  // one store read a cycle: refills first, then a head missing its fields
  logic store_read;
  logic [FlowBits-1:0] store_read_flow;
  logic store_read_late;
  cell_word_t store_read_data;
  logic store_data_q;
  logic store_data_late_q;
  logic refill_late;

  assign refill_late = late_q.refill;
  assign refill_o = wheel_q.refill || late_q.refill;
  assign refill_flow_o = refill_late ? late_q.flow : wheel_q.flow;

  always_comb begin
    store_read      = 1'b0;
    store_read_flow = refill_next_i;
    store_read_late = refill_late;
    if (refill_o) begin
      store_read = 1'b1;
    end else if (merge_i && !wheel_q.busy) begin
      store_read      = 1'b1;
      store_read_flow = merge_head_i;
      store_read_late = 1'b0;
    end else if (wheel_q.busy && !wheel_q.info_known && !(store_data_q && !store_data_late_q)) begin
      store_read      = 1'b1;
      store_read_flow = wheel_q.flow;
      store_read_late = 1'b0;
    end
  end

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH($bits(cell_word_t))
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (store_read),
      .read_addr_i (store_read_flow),
      .read_data_o (store_read_data),
      .write_i     (store_i),
      .write_addr_i(store_flow_i),
      .write_data_i(store_word_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_data_q      <= 1'b0;
      store_data_late_q <= 1'b0;
    end else begin
      store_data_q      <= store_read && !clear_i;
      store_data_late_q <= store_read_late;
    end
  end

  // a head with the store data of this cycle folded in
  function automatic queue_t complete(queue_t queue, logic arriving, cell_word_t data);
    queue_t updated;
    updated = queue;
    if (arriving) begin
      if (!queue.due_known) updated.word.due = data.due;
      updated.word.info  = data.info;
      updated.due_known  = 1'b1;
      updated.info_known = 1'b1;
    end
    return updated;
  endfunction

  queue_t wheel_now;
  queue_t late_now;

  assign wheel_now = complete(wheel_q, store_data_q && !store_data_late_q, store_read_data);
  assign late_now = complete(late_q, store_data_q && store_data_late_q, store_read_data);

  assign wheel_valid_o = wheel_now.busy && !wheel_now.refill && wheel_now.info_known;
  assign wheel_flow_o = wheel_now.flow;
  assign wheel_word_o = wheel_now.word;
  assign wheel_busy_o = wheel_q.busy;
  assign late_valid_o = late_now.busy && !late_now.refill && late_now.info_known;
  assign late_flow_o = late_now.flow;
  assign late_word_o = late_now.word;
  assign late_busy_o = late_q.busy;

  // wheel queue
  always_comb begin
    wheel_d = wheel_now;
    if (wheel_q.refill) begin
      wheel_d.refill     = 1'b0;
      wheel_d.flow       = refill_next_i;
      wheel_d.due_known  = 1'b0;
      wheel_d.info_known = 1'b0;
    end
    if (pop_wheel_i) begin
      if (wheel_q.flow == wheel_q.tail) begin
        wheel_d.busy = 1'b0;
      end else begin
        wheel_d.refill     = 1'b1;
        wheel_d.due_known  = 1'b0;
        wheel_d.info_known = 1'b0;
      end
    end
    if (merge_i) begin
      if (!wheel_d.busy) begin
        wheel_d.busy       = 1'b1;
        wheel_d.refill     = 1'b0;
        wheel_d.flow       = merge_head_i;
        wheel_d.word.due   = merge_due_i;
        wheel_d.due_known  = 1'b1;
        wheel_d.info_known = 1'b0;
      end
      wheel_d.tail = merge_tail_i;
    end
  end

  assign link_wheel_o      = merge_i && wheel_q.busy;
  assign link_wheel_flow_o = wheel_q.tail;
  assign link_wheel_next_o = merge_head_i;

  // late queue; a mover reaching an empty queue may be taken in the same cycle
  always_comb begin
    late_d = late_now;
    if (late_q.refill) begin
      late_d.refill     = 1'b0;
      late_d.flow       = refill_next_i;
      late_d.due_known  = 1'b0;
      late_d.info_known = 1'b0;
    end
    if (pop_late_i && late_q.busy) begin
      if (late_q.flow == late_q.tail) begin
        late_d.busy = 1'b0;
      end else begin
        late_d.refill     = 1'b1;
        late_d.due_known  = 1'b0;
        late_d.info_known = 1'b0;
      end
    end
    if (move_i && !(pop_late_i && !late_q.busy)) begin
      if (!late_d.busy) begin
        late_d.busy       = 1'b1;
        late_d.refill     = 1'b0;
        late_d.flow       = move_flow_i;
        late_d.word       = move_word_i;
        late_d.due_known  = 1'b1;
        late_d.info_known = 1'b1;
      end
      late_d.tail = move_flow_i;
    end
  end

  assign link_late_o      = move_i && late_q.busy;
  assign link_late_flow_o = late_q.tail;
  assign link_late_next_o = move_flow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_q <= '0;
      late_q  <= '0;
    end else if (clear_i) begin
      wheel_q.busy   <= 1'b0;
      wheel_q.refill <= 1'b0;
      late_q.busy    <= 1'b0;
      late_q.refill  <= 1'b0;
    end else begin
      wheel_q <= wheel_d;
      late_q  <= late_d;
    end
  end

  // a popped head was complete, and a refill never meets another pop
  `JTG_ASSERT(PopWheelComplete, pop_wheel_i |-> wheel_valid_o)
  `JTG_ASSERT(PopLateComplete, pop_late_i |-> late_valid_o || (move_i && !late_q.busy))
  `JTG_ASSERT(OneRefill, !(wheel_q.refill && late_q.refill))
  `JTG_ASSERT(RefillHasStore, refill_o |-> store_read)
  `JTG_ASSERT(StoreNotOverwritten, !(store_i && store_read && store_flow_i == store_read_flow))

endmodule
