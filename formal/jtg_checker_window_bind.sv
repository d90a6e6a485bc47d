// the window is checked where the bank uses its result
bind jtg_checker jtg_checker_window_props #(
    .WINDOW(WINDOW)
) u_window_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_i        (compare_valid_q && (compare_kind_q == SlotRecord)),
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
