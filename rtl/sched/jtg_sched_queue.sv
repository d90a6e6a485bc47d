`include "jtg_assert.svh"

module jtg_sched_queue
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    // slot list from the scanner
    input  logic                  merge_i,
    input  logic   [FlowBits-1:0] merge_head_i,
    input  logic   [FlowBits-1:0] merge_second_i,
    input  logic   [FlowBits-1:0] merge_tail_i,
    input  cycle_t                merge_due_i,
    // holding set cell moving to the late queue
    input  logic                  move_i,
    input  logic   [FlowBits-1:0] move_flow_i,
    input  cycle_t                move_due_i,
    // heads taken by the choice
    input  logic                  pop_wheel_i,
    input  logic                  pop_late_i,
    // refill of the second, next pointer in the pop cycle and due one cycle later
    output logic                  refill_o,
    output logic   [FlowBits-1:0] refill_flow_o,
    input  logic   [FlowBits-1:0] refill_next_i,
    input  cycle_t                refill_due_i,
    // heads
    output logic                  wheel_valid_o,
    output logic   [FlowBits-1:0] wheel_flow_o,
    output cycle_t                wheel_due_o,
    output logic                  late_valid_o,
    output logic   [FlowBits-1:0] late_flow_o,
    output cycle_t                late_due_o,
    // seconds for the order stage, and a late head that the move of this cycle brings
    output cycle_t                wheel_second_due_o,
    output logic                  wheel_two_o,
    output cycle_t                late_second_due_o,
    output logic                  late_head_moved_o,
    // next pointer writes, the late ones made by holding entry
    output logic                  link_wheel_o,
    output logic   [FlowBits-1:0] link_wheel_flow_o,
    output logic   [FlowBits-1:0] link_wheel_next_o,
    output logic                  late_link_o,
    output logic   [FlowBits-1:0] late_tail_o
);

  typedef struct packed {
    logic                      valid;
    logic [FlowBits-1:0] flow;
    cycle_t                    due;
  } position_t;

  typedef struct packed {
    position_t           head;
    position_t           second;
    queue_size_e         size;
    logic [FlowBits-1:0] tail;
    logic                refill;
  } queue_t;

  queue_t wheel_q;
  queue_t wheel_d;
  queue_t late_q;
  queue_t late_d;
  logic [FlowBits-1:0] refill_next_q;

  // pop of the head, with a refill of the second from three cells on
  function automatic queue_t pop_head(queue_t queue);
    queue_t updated;
    updated = queue;
    updated.second.valid = 1'b0;
    unique case (queue.size)
      QueueOne: begin
        updated.head.valid = 1'b0;
        updated.size = QueueEmpty;
      end
      QueueTwo: begin
        updated.head = queue.second;
        updated.size = QueueOne;
      end
      default: begin
        updated.head   = queue.second;
        updated.refill = 1'b1;
      end
    endcase
    return updated;
  endfunction

  // second loaded from the refill, two cells when it is the tail
  function automatic queue_t load_second(queue_t queue, logic [FlowBits-1:0] flow, cycle_t due);
    queue_t updated;
    updated = queue;
    if (queue.refill) begin
      updated.refill = 1'b0;
      updated.second = '{valid: 1'b1, flow : flow, due: due};
      updated.size   = (flow == queue.tail) ? QueueTwo : QueueMore;
    end
    return updated;
  endfunction

  queue_t wheel_now;
  queue_t late_now;

  assign wheel_now          = load_second(wheel_q, refill_next_q, refill_due_i);
  assign late_now           = load_second(late_q, refill_next_q, refill_due_i);
  assign wheel_valid_o      = wheel_now.head.valid;
  assign wheel_flow_o       = wheel_now.head.flow;
  assign wheel_due_o        = wheel_now.head.due;
  assign late_valid_o       = late_now.head.valid;
  assign late_flow_o        = late_now.head.flow;
  assign late_due_o         = late_now.head.due;

  assign wheel_second_due_o = wheel_q.second.due;
  assign wheel_two_o        = wheel_q.size == QueueTwo || wheel_q.size == QueueMore;
  assign late_second_due_o  = late_q.second.due;

  // wheel queue, pop then merge
  queue_t wheel_popped;
  logic   merge_single;
  logic   merge_pair;

  assign merge_single = merge_head_i == merge_tail_i;
  assign merge_pair   = merge_second_i == merge_tail_i;

  always_comb begin
    wheel_popped = pop_wheel_i ? pop_head(wheel_now) : wheel_now;
    wheel_d = wheel_popped;
    if (merge_i) begin
      wheel_d.tail = merge_tail_i;
      unique case (wheel_popped.size)
        QueueEmpty: begin
          wheel_d.head   = '{valid: 1'b1, flow : merge_head_i, due: merge_due_i};
          wheel_d.second = '{valid: !merge_single, flow : merge_second_i, due: merge_due_i};
          wheel_d.size   = merge_single ? QueueOne : (merge_pair ? QueueTwo : QueueMore);
        end
        QueueOne: begin
          wheel_d.second = '{valid: 1'b1, flow : merge_head_i, due: merge_due_i};
          wheel_d.size   = merge_single ? QueueTwo : QueueMore;
        end
        default: begin
          wheel_d.size = QueueMore;
        end
      endcase
    end
  end

  assign link_wheel_o      = merge_i && (wheel_popped.size == QueueTwo || wheel_popped.size == QueueMore);
  assign link_wheel_flow_o = wheel_popped.tail;
  assign link_wheel_next_o = merge_head_i;

  // late queue, pop then move
  // A mover that reaches an empty late queue may be taken in the same cycle.
  queue_t late_popped;
  logic   take_mover;
  logic   late_move;

  assign take_mover = pop_late_i && !late_now.head.valid;
  assign late_move  = move_i && !take_mover;

  always_comb begin
    late_popped = (pop_late_i && !take_mover) ? pop_head(late_now) : late_now;
    late_d = late_popped;
    if (late_move) begin
      late_d.tail = move_flow_i;
      unique case (late_popped.size)
        QueueEmpty: begin
          late_d.head = '{valid: 1'b1, flow : move_flow_i, due: move_due_i};
          late_d.size = QueueOne;
        end
        QueueOne: begin
          late_d.second = '{valid: 1'b1, flow : move_flow_i, due: move_due_i};
          late_d.size   = QueueTwo;
        end
        default: begin
          late_d.size = QueueMore;
        end
      endcase
    end
  end

  assign late_head_moved_o = late_move && late_popped.size == QueueEmpty;
  assign late_link_o = late_move && (late_popped.size == QueueTwo || late_popped.size == QueueMore);
  assign late_tail_o = late_popped.tail;

  // refill of the queue that pops a head with three or more cells
  assign refill_o = (pop_wheel_i && wheel_now.size == QueueMore) ||
                    (pop_late_i && !take_mover && late_now.size == QueueMore);
  assign refill_flow_o = pop_late_i ? late_now.second.flow : wheel_now.second.flow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_q <= '0;
      late_q  <= '0;
    end else if (clear_i) begin
      wheel_q.head.valid   <= 1'b0;
      wheel_q.second.valid <= 1'b0;
      wheel_q.size         <= QueueEmpty;
      wheel_q.refill       <= 1'b0;
      late_q.head.valid    <= 1'b0;
      late_q.second.valid  <= 1'b0;
      late_q.size          <= QueueEmpty;
      late_q.refill        <= 1'b0;
    end else begin
      wheel_q <= wheel_d;
      late_q  <= late_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refill_o) begin
      refill_next_q <= refill_next_i;
    end
  end

  function automatic logic has_second(queue_size_e size, logic refill);
    return size == QueueTwo || (size == QueueMore && !refill);
  endfunction

  // a popped head is present, and a pop never meets a pending refill
  `JTG_ASSERT(PopWheelHead, pop_wheel_i |-> wheel_now.head.valid)
  `JTG_ASSERT(PopLateHead, pop_late_i |-> late_now.head.valid || move_i)
  `JTG_ASSERT(PopAfterRefill, (pop_wheel_i || pop_late_i) |-> !wheel_q.refill && !late_q.refill)
  `JTG_ASSERT(OneRefill, !(wheel_q.refill && late_q.refill))
  `JTG_ASSERT(WheelSecondBySize, wheel_now.second.valid == has_second(wheel_now.size,
                                                                      wheel_now.refill))
  `JTG_ASSERT(LateSecondBySize, late_now.second.valid == has_second(late_now.size, late_now.refill))
  `JTG_ASSERT(WheelHeadBySize, wheel_now.head.valid == (wheel_now.size != QueueEmpty))
  `JTG_ASSERT(LateHeadBySize, late_now.head.valid == (late_now.size != QueueEmpty))

endmodule
