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
    // late queue named by the selection, and the heads the commit takes
    input  logic                  sel_late_i,
    input  logic                  pop_wheel_i,
    input  logic                  pop_late_i,
    // purge of a cell behind the head: the flow and the cell before it when it is further in
    input  logic                  purge_i,
    input  logic   [FlowBits-1:0] purge_flow_i,
    input  logic   [FlowBits-1:0] purge_prev_i,
    output logic                  purge_second_o,
    output logic                  purge_tail_o,
    output logic   [FlowBits-1:0] purge_head_o,
    output logic                  purge_append_o,
    output logic   [FlowBits-1:0] purge_append_head_o,
    // refill of the second, next pointer in the pop cycle and due one cycle later
    output logic                  refill_o,
    output logic   [FlowBits-1:0] refill_flow_o,
    output logic                  wheel_refill_o,
    output logic                  late_refill_o,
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
    output logic [PoppedPicks-1:0] wheel_two_pick_o,
    output cycle_t                late_second_due_o,
    output logic                  wheel_second_valid_o,
    output logic   [FlowBits-1:0] wheel_second_flow_o,
    output logic                  late_second_valid_o,
    output logic   [FlowBits-1:0] late_second_flow_o,
    output logic                  late_head_moved_o,
    // stale bits read now for the flows that can head each queue in the next cycle, and the
    // registered flags of the heads
    input  logic                  head_stale_i,
    input  logic                  late_head_stale_i,
    input  logic                  merge_stale_i,
    input  logic                  second_stale_i,
    input  logic                  move_stale_i,
    output logic                  wheel_stale_o,
    output logic                  late_stale_o,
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
    logic                head_stale;
  } queue_t;

  queue_t wheel_q;
  queue_t wheel_d;
  queue_t late_q;
  queue_t late_d;
  logic [FlowBits-1:0] refill_next_q;

  // pop of the head, with a refill of the second from three cells on
  function automatic queue_t pop_head(queue_t queue, logic second_stale);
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
        updated.head_stale = second_stale;
        updated.size = QueueOne;
      end
      default: begin
        updated.head       = queue.second;
        updated.head_stale = second_stale;
        updated.refill     = 1'b1;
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

  function automatic logic two_or_more(queue_size_e size);
    return size == QueueTwo || size == QueueMore;
  endfunction

  // Purge of the second or a later cell, on the queue with this cycle's refill loaded. A second
  // of three or more cells is refilled from its next pointer, and a purged tail hands its place
  // to the cell before it.
  function automatic queue_t purge_cell(queue_t queue, logic [FlowBits-1:0] flow,
                                        logic [FlowBits-1:0] prev);
    queue_t updated;
    updated = queue;
    if (queue.second.valid && queue.second.flow == flow) begin
      updated.second.valid = 1'b0;
      if (queue.size == QueueTwo) begin
        updated.size = QueueOne;
        updated.tail = queue.head.flow;
      end else begin
        updated.refill = 1'b1;
      end
    end else if (queue.size == QueueMore && queue.tail == flow) begin
      updated.tail = prev;
      if (queue.second.flow == prev) begin
        updated.size = QueueTwo;
      end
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
  assign wheel_refill_o     = wheel_q.refill;
  assign late_refill_o      = late_q.refill;
  assign late_second_due_o  = late_q.second.due;

  assign wheel_second_valid_o = wheel_now.second.valid;
  assign wheel_second_flow_o  = wheel_now.second.flow;
  assign late_second_valid_o  = late_now.second.valid;
  assign late_second_flow_o   = late_now.second.flow;

  // merge of a slot list
  logic merge_single;
  logic merge_pair;

  assign merge_single = merge_head_i == merge_tail_i;
  assign merge_pair   = merge_second_i == merge_tail_i;

  function automatic queue_t merge_list(queue_t queue, logic merge, logic single, logic pair,
                                        logic [FlowBits-1:0] head, logic [FlowBits-1:0] second,
                                        logic [FlowBits-1:0] tail, cycle_t due, logic head_stale);
    queue_t updated;
    updated = queue;
    if (merge) begin
      updated.tail = tail;
      unique case (queue.size)
        QueueEmpty: begin
          updated.head   = '{valid: 1'b1, flow : head, due: due};
          updated.head_stale = head_stale;
          updated.second = '{valid: !single, flow : second, due: due};
          updated.size   = single ? QueueOne : (pair ? QueueTwo : QueueMore);
        end
        QueueOne: begin
          updated.second = '{valid: 1'b1, flow : head, due: due};
          updated.size   = single ? QueueTwo : QueueMore;
        end
        default: begin
          updated.size = QueueMore;
        end
      endcase
    end
    return updated;
  endfunction

  // move of a holding entry
  function automatic queue_t move_cell(queue_t queue, logic move, logic [FlowBits-1:0] flow,
                                       cycle_t due, logic stale);
    queue_t updated;
    updated = queue;
    if (move) begin
      updated.tail = flow;
      unique case (queue.size)
        QueueEmpty: begin
          updated.head = '{valid: 1'b1, flow : flow, due: due};
          updated.head_stale = stale;
          updated.size = QueueOne;
        end
        QueueOne: begin
          updated.second = '{valid: 1'b1, flow : flow, due: due};
          updated.size   = QueueTwo;
        end
        default: begin
          updated.size = QueueMore;
        end
      endcase
    end
    return updated;
  endfunction

  // Each head's flag is read again in every cycle, so a kept head takes its own read.
  queue_t wheel_read;
  queue_t late_read;

  always_comb begin
    wheel_read            = wheel_now;
    wheel_read.head_stale = head_stale_i;
    late_read             = late_now;
    late_read.head_stale  = late_head_stale_i;
  end

  assign wheel_stale_o = wheel_q.head_stale;
  assign late_stale_o  = late_q.head_stale;

  // The commit arrives late, so each queue's next state is formed with and without its pop
  // from registers, and the pop picks one in front of the registers.

  // wheel queue, pop then merge
  queue_t wheel_popped;
  queue_t wheel_kept_d;
  queue_t wheel_popped_d;

  assign wheel_popped = pop_head(wheel_read, second_stale_i);
  assign wheel_kept_d = merge_list(
      wheel_read,
      merge_i,
      merge_single,
      merge_pair,
      merge_head_i,
      merge_second_i,
      merge_tail_i,
      merge_due_i,
      merge_stale_i
  );
  assign wheel_popped_d = merge_list(
      wheel_popped,
      merge_i,
      merge_single,
      merge_pair,
      merge_head_i,
      merge_second_i,
      merge_tail_i,
      merge_due_i,
      merge_stale_i
  );
  queue_t wheel_purged_d;

  assign wheel_purged_d = merge_list(
      purge_cell(wheel_read, purge_flow_i, purge_prev_i),
      merge_i,
      merge_single,
      merge_pair,
      merge_head_i,
      merge_second_i,
      merge_tail_i,
      merge_due_i,
      merge_stale_i
  );
  assign wheel_d = pop_wheel_i ? wheel_popped_d : purge_i ? wheel_purged_d : wheel_kept_d;

  // The link write follows the queue before the pop, so no write enable waits for the commit.
  // When a pop leaves one cell, the merge makes the second and the write links the tail to it,
  // a pointer that no refill reads.
  assign link_wheel_o = merge_i && two_or_more(wheel_now.size);
  assign link_wheel_flow_o = wheel_now.tail;
  assign link_wheel_next_o = merge_head_i;

  // late queue, pop then move
  // A mover that reaches an empty late queue may be taken in the same cycle, which leaves the
  // queue as it is.
  queue_t late_popped;
  queue_t late_kept_d;
  queue_t late_popped_d;
  logic   take_mover;

  assign take_mover = !late_now.head.valid;
  assign late_popped = pop_head(late_read, second_stale_i);
  assign late_kept_d = move_cell(late_read, move_i, move_flow_i, move_due_i, move_stale_i);
  assign late_popped_d = take_mover ? late_read : move_cell(
      late_popped, move_i, move_flow_i, move_due_i, move_stale_i
  );
  queue_t late_purged_d;

  assign late_purged_d = move_cell(
      purge_cell(late_read, purge_flow_i, purge_prev_i), move_i, move_flow_i, move_due_i,
      move_stale_i
  );
  assign late_d = pop_late_i ? late_popped_d : purge_i ? late_purged_d : late_kept_d;

  logic late_moved_kept;
  logic late_moved_popped;

  assign late_moved_kept   = move_i && late_now.size == QueueEmpty;
  assign late_moved_popped = move_i && !take_mover && late_popped.size == QueueEmpty;
  assign late_head_moved_o = pop_late_i ? late_moved_popped : late_moved_kept;
  assign late_link_o       = move_i && two_or_more(late_now.size);
  assign late_tail_o       = late_now.tail;

  // Refill of a popped queue with three or more cells. The next pointer is read for the named
  // queue's second in every cycle, so its address does not wait for the commit.
  logic refill_wheel;
  logic refill_late;

  assign refill_wheel  = wheel_now.size == QueueMore;
  assign refill_late   = late_now.size == QueueMore;
  // the purge compares, from the queues as this cycle finds them
  logic wheel_second_hit;
  logic late_second_hit;
  logic wheel_tail_hit;
  logic late_tail_hit;

  assign wheel_second_hit = wheel_now.second.valid && wheel_now.second.flow == purge_flow_i;
  assign late_second_hit  = late_now.second.valid && late_now.second.flow == purge_flow_i;
  assign wheel_tail_hit   = two_or_more(wheel_now.size) && wheel_now.tail == purge_flow_i;
  assign late_tail_hit    = two_or_more(late_now.size) && late_now.tail == purge_flow_i;

  assign purge_second_o = wheel_second_hit || late_second_hit;
  assign purge_tail_o   = wheel_tail_hit || late_tail_hit;
  assign purge_head_o   = late_second_hit ? late_now.head.flow : wheel_now.head.flow;

  // a merge or move behind a purged tail is linked to the cell before it
  assign purge_append_o = (wheel_tail_hit && merge_i) || (late_tail_hit && move_i);
  assign purge_append_head_o = late_tail_hit ? move_flow_i : merge_head_i;

  assign refill_o = (pop_wheel_i && refill_wheel) || (pop_late_i && refill_late) ||
      (purge_i && ((wheel_second_hit && refill_wheel) || (late_second_hit && refill_late)));
  assign refill_flow_o = sel_late_i ? late_now.second.flow : wheel_now.second.flow;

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

  // copies of the wheel queue's size test for the pick of the popped head's next due
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wheel_two_pick_o <= '0;
    end else if (clear_i) begin
      wheel_two_pick_o <= '0;
    end else begin
      wheel_two_pick_o <= {PoppedPicks{two_or_more(wheel_d.size)}};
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

  // a popped head is present, and the refills of a channel never overlap
  `JTG_ASSERT(PopWheelHead, pop_wheel_i |-> wheel_now.head.valid)
  `JTG_ASSERT(PopLateHead, pop_late_i |-> late_now.head.valid || move_i)
  `JTG_ASSERT(PopLateNamed, pop_late_i |-> sel_late_i)
  `JTG_ASSERT(OneRefill, !(wheel_q.refill && late_q.refill))
  `JTG_ASSERT(WheelTwoCopies, wheel_two_pick_o == {PoppedPicks{two_or_more(wheel_q.size)}})
  `JTG_ASSERT(PurgeNoPop, purge_i |-> !pop_wheel_i && !pop_late_i)
  `JTG_ASSERT(PurgeNotHead, purge_i |-> !(wheel_now.head.valid && wheel_now.head.flow == purge_flow_i)
              && !(late_now.head.valid && late_now.head.flow == purge_flow_i))
  `JTG_ASSERT(RefillLanded, !wheel_now.refill && !late_now.refill)
  `JTG_ASSERT(WheelSecondBySize, wheel_now.second.valid == has_second(wheel_now.size,
                                                                      wheel_now.refill))
  `JTG_ASSERT(LateSecondBySize, late_now.second.valid == has_second(late_now.size, late_now.refill))
  `JTG_ASSERT(WheelHeadBySize, wheel_now.head.valid == (wheel_now.size != QueueEmpty))
  `JTG_ASSERT(LateHeadBySize, late_now.head.valid == (late_now.size != QueueEmpty))

endmodule
