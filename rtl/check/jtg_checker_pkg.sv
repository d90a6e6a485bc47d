package jtg_checker_pkg;

  import jtg_pkg::*;

  // Records are ordered on the low bits of their arrival cycle. Every record
  // inside the slow path and the bank queues is far less than half this range
  // old, so a modular compare gives the true order.
  localparam int unsigned OrderCycleBits = 11;

  // The slow path assumes a record reaches it at most this many cycles after
  // its arrival cycle, and the verifier sends each one RecordDelay cycles
  // after it. Beyond 12 cycles an aligned burst of eight ports would miss the
  // merge deadline.
  localparam int unsigned RecordLatency = 16;

  // a table operation takes the next slot once it has waited this long
  localparam int unsigned TableWaitLimit = 128;
  localparam int unsigned TableWaitBits = 8;

  // own-port delay buffer, sized for the merge delay plus the bank backlog
  localparam int unsigned OwnQueueDepth = 64;

  localparam int unsigned RecordBits = $bits(rx_record_t);
  localparam int unsigned UpdateBits = $bits(stat_update_t);

  typedef logic [OrderCycleBits-1:0] order_cycle_t;

  typedef struct packed {
    order_cycle_t cycle;
    port_t        port;
  } order_key_t;

  // the operation in a slot of the bank pipeline
  typedef enum logic [1:0] {
    SlotRecord = 2'd0,
    SlotRead   = 2'd1,
    SlotWrite  = 2'd2
  } slot_kind_e;

  // a before b, arrival cycle first, then port
  function automatic logic key_before(order_key_t a, order_key_t b);
    order_cycle_t difference;
    difference = a.cycle - b.cycle;
    if (difference == '0) begin
      return a.port < b.port;
    end
    return difference[OrderCycleBits-1];
  endfunction

  // the later of two cycles in modular order
  function automatic order_cycle_t cycle_later(order_cycle_t a, order_cycle_t b);
    order_cycle_t difference;
    difference = b - a;
    return difference[OrderCycleBits-1] ? a : b;
  endfunction

endpackage
