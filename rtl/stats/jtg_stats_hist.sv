`include "jtg_assert.svh"

module jtg_stats_hist
  import jtg_pkg::*;
  import jtg_stats_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // updates
    input  logic                            update_valid_i,
    input  class_e                          update_class_i,
    input  logic                            update_latency_valid_i,
    input  latency_t                        update_latency_i,
    input  logic                            update_post_i,
    input  latency_t                        hist_base_i,
    input  logic        [HistShiftBits-1:0] hist_shift_i,
    // class of each update, in step with the bins
    output logic                            class_valid_o,
    output class_e                          class_o,
    output logic                            post_o,
    // wipe and snapshot copy
    input  logic                            wipe_live_i,
    input  logic                            wipe_snap_i,
    input  logic                            copy_i,
    // table reads
    input  logic        [     HistBins-1:0] read_live_i,
    input  logic        [     HistBins-1:0] read_snap_i,
    output hist_count_t                     read_count_o
);

  typedef struct packed {
    logic   valid;
    logic   counted;
    class_e cls;
    logic   post;
  } hist_op_t;

  localparam int unsigned DiffBits = LatencyBits + 1;
  localparam int unsigned SplitBits = LatencyBits / 2;
  localparam int unsigned UpperBits = LatencyBits - SplitBits;
  localparam hist_bin_t LastBin = hist_bin_t'(HistBins - 1);

  hist_op_t s1_op_q;
  hist_op_t s2_op_q;
  hist_op_t s3_op_q;
  logic [SplitBits-1:0] s1_low_q;
  logic s1_borrow_q;
  logic [UpperBits-1:0] s1_latency_upper_q;
  logic [UpperBits-1:0] s1_base_upper_q;
  logic [DiffBits-1:0] s2_diff_q;
  hist_bin_t s3_bin_q;
  hist_count_t live_q[HistBins];
  hist_count_t snap_q[HistBins];

  // offset from the base, the low half before stage 1 and the upper half in it
  logic [SplitBits:0] low_diff;
  logic [UpperBits:0] upper_diff;
  logic [DiffBits-1:0] diff;

  assign low_diff = {1'b0, update_latency_i[SplitBits-1:0]} - {1'b0, hist_base_i[SplitBits-1:0]};
  assign upper_diff = {1'b0, s1_latency_upper_q} - {1'b0, s1_base_upper_q} -
      (UpperBits + 1)'(s1_borrow_q);
  assign diff = {upper_diff, s1_low_q};

  // stage 2, bin width and clamp
  latency_t  scaled;
  hist_bin_t bin;

  assign scaled = s2_diff_q[LatencyBits-1:0] >> hist_shift_i;

  always_comb begin
    if (s2_diff_q[DiffBits-1]) begin
      bin = '0;
    end else if (|scaled[LatencyBits-1:HistBinBits]) begin
      bin = LastBin;
    end else begin
      bin = scaled[HistBinBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_op_q <= '0;
      s2_op_q <= '0;
      s3_op_q <= '0;
    end else begin
      s1_op_q.valid   <= update_valid_i;
      s1_op_q.counted <= update_valid_i && update_latency_valid_i;
      s1_op_q.cls     <= update_class_i;
      s1_op_q.post    <= update_post_i;
      s2_op_q         <= s1_op_q;
      s3_op_q         <= s2_op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_low_q           <= low_diff[SplitBits-1:0];
    s1_borrow_q        <= low_diff[SplitBits];
    s1_latency_upper_q <= update_latency_i[LatencyBits-1:SplitBits];
    s1_base_upper_q    <= hist_base_i[LatencyBits-1:SplitBits];
    s2_diff_q          <= diff;
    s3_bin_q           <= bin;
  end

  // stage 3, bins
  always_ff @(posedge clk_i) begin
    if (wipe_live_i) begin
      for (int index = 0; index < HistBins; index++) begin
        live_q[index] <= '0;
      end
    end else if (s3_op_q.counted && !(&live_q[s3_bin_q])) begin
      live_q[s3_bin_q] <= live_q[s3_bin_q] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wipe_snap_i) begin
      for (int index = 0; index < HistBins; index++) begin
        snap_q[index] <= '0;
      end
    end else if (copy_i) begin
      snap_q <= live_q;
    end
  end

  assign class_valid_o = s3_op_q.valid;
  assign class_o = s3_op_q.cls;
  assign post_o = s3_op_q.valid && s3_op_q.post;
  // table read, one select bit set at most
  always_comb begin
    read_count_o = '0;
    for (int index = 0; index < HistBins; index++) begin
      read_count_o |= (read_live_i[index] ? live_q[index] : '0) |
          (read_snap_i[index] ? snap_q[index] : '0);
    end
  end

  `JTG_ASSERT(CountedIsValid, s3_op_q.counted |-> s3_op_q.valid)
  `JTG_ASSERT(BinSaturates, s3_op_q.counted && !wipe_live_i |=> live_q[$past(s3_bin_q)] != '0)
  `JTG_ASSERT(OneReadSelect, $onehot0({read_live_i, read_snap_i}))
  `JTG_ASSERT(ShiftKnown, s2_op_q.counted |-> !$isunknown(hist_shift_i))

endmodule
