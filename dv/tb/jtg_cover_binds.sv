// Corner-case cover points, bound into the design by coverage builds only.

module jtg_checker_cover
  import jtg_pkg::*;
(
    input logic   clk_i,
    input logic   record_i,
    input logic   late_i,
    input logic   misdelivered_i,
    input logic   own_waiting_i,
    input class_e class_i,
    input seq_t   seq_i,
    input seq_t   next_i
);

  // sequence wrap
  cov_wrap_in_order: cover property (@(posedge clk_i)
      record_i && class_i == ClassInOrder && seq_i < next_i);
  cov_wrap_reordered: cover property (@(posedge clk_i)
      record_i && class_i == ClassReordered && seq_i > next_i);

  // classes
  cov_reordered: cover property (@(posedge clk_i) record_i && class_i == ClassReordered);
  cov_duplicate: cover property (@(posedge clk_i) record_i && class_i == ClassDuplicate);
  cov_beyond: cover property (@(posedge clk_i) record_i && class_i == ClassBeyond);

  // misdelivery
  cov_misdelivered_among_own: cover property (@(posedge clk_i)
      record_i && misdelivered_i && own_waiting_i);
  cov_late_merge: cover property (@(posedge clk_i) record_i && late_i);

endmodule

module jtg_credit_cover
  import jtg_pkg::*;
#(
    parameter int unsigned Channels = 8
) (
    input logic                clk_i,
    input logic [Channels-1:0] offer_i,
    input logic [Channels-1:0] credit_ok_i,
    input logic                return_valid_i,
    input resync_phase_e       phase_i
);

  cov_offer_without_credit: cover property (@(posedge clk_i) |(offer_i & ~credit_ok_i));
  cov_resync_drain: cover property (@(posedge clk_i) phase_i == ResyncDrain);
  cov_return_in_load: cover property (@(posedge clk_i) phase_i == ResyncLoad && return_valid_i);

endmodule

module jtg_control_cover
  import jtg_pkg::*;
(
    input logic                 clk_i,
    input logic [NumErrors-1:0] set_i,
    input logic [NumErrors-1:0] clear_i
);

  cov_credit_overflow: cover property (@(posedge clk_i) set_i[ErrCreditOverflow]);
  cov_credit_starved: cover property (@(posedge clk_i) set_i[ErrCreditStarved]);
  cov_slow_overrun: cover property (@(posedge clk_i) set_i[ErrSlowOverrun]);
  cov_snap_refused: cover property (@(posedge clk_i) set_i[ErrSnapRefused]);
  cov_snap_done: cover property (@(posedge clk_i) set_i[ErrSnapDone]);
  cov_table_error: cover property (@(posedge clk_i) set_i[ErrTable]);
  cov_stale: cover property (@(posedge clk_i) set_i[ErrStale]);
  cov_set_and_clear: cover property (@(posedge clk_i) |(set_i & clear_i));

endmodule

bind jtg_checker jtg_checker_cover u_cover (
    .clk_i         (clk_i),
    .record_i      (compare_record),
    .late_i        (compare_late),
    .misdelivered_i(compare_record_q.misdelivered),
    .own_waiting_i (own_head_valid),
    .class_i       (window_class),
    .seq_i         (compare_record_q.seq),
    .next_i        (state_in.next)
);

bind jtg_credit_port jtg_credit_cover #(
    .Channels(NumChannels)
) u_cover (
    .clk_i         (clk_i),
    .offer_i       (offer_i),
    .credit_ok_i   (ok_q),
    .return_valid_i(return_valid_i),
    .phase_i       (phase_q)
);

bind jtg_control jtg_control_cover u_cover (
    .clk_i  (clk_i),
    .set_i  (err_set),
    .clear_i(err_clear)
);
