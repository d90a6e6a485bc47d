`include "jtg_assert.svh"

module jtg_stats_ports
  import jtg_pkg::*;
  import jtg_stats_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // events
    input  tx_flags_t                         tx_event_i,
    input  rx_flags_t                         rx_event_i,
    input  bank_event_t                       bank_event_i,
    input  logic                              class_valid_i,
    input  class_e                            class_i,
    // wipe and snapshot copy, by group
    input  logic                              wipe_live_i,
    input  logic                              wipe_snap_i,
    input  logic                              copy_tx_i,
    input  logic                              copy_class_i,
    input  logic                              copy_rx_i,
    input  logic                              copy_bank_i,
    // table reads
    input  logic        [NumPortCounters-1:0] read_live_i,
    input  logic        [NumPortCounters-1:0] read_snap_i,
    output port_split_t                       read_count_o
);

  typedef logic [NumPortCounters-1:0] counter_mask_t;

  function automatic counter_mask_t counter_bit(port_counter_e id);
    return counter_mask_t'(1) << id;
  endfunction

  // the boundary reaches each group in its own cycle
  localparam counter_mask_t TxGroup = counter_bit(
      PcTxCells
  ) | counter_bit(
      PcTxBytes
  ) | counter_bit(
      PcCreditOverflow
  ) | counter_bit(
      PcTxDropped
  );
  localparam counter_mask_t ClassGroup = counter_bit(
      PcRxInOrder
  ) | counter_bit(
      PcRxReordered
  ) | counter_bit(
      PcRxDuplicate
  ) | counter_bit(
      PcRxBeyond
  );
  localparam counter_mask_t RxGroup = counter_bit(
      PcHeaderError
  ) | counter_bit(
      PcFramingError
  ) | counter_bit(
      PcCrcError
  ) | counter_bit(
      PcStaleEpoch
  ) | counter_bit(
      PcMisdelivered
  ) | counter_bit(
      PcRxCells
  );
  localparam counter_mask_t BankGroup = counter_bit(PcOverrun) | counter_bit(PcLateMerge);

  port_split_t live_q[NumPortCounters];
  port_split_t snap_q[NumPortCounters];
  cell_len_t increment[NumPortCounters];
  counter_mask_t copy;

  // increments, the received-cell counter sits at id 15
  always_comb begin
    for (int id = 0; id < NumPortCounters; id++) begin
      increment[id] = '0;
    end
    increment[PcTxCells]        = cell_len_t'(tx_event_i.sent);
    increment[PcTxBytes]        = tx_event_i.sent ? tx_event_i.length : '0;
    increment[PcCreditOverflow] = cell_len_t'(tx_event_i.credit_overflow);
    increment[PcTxDropped]      = cell_len_t'(tx_event_i.dropped);
    increment[PcRxInOrder]      = cell_len_t'(class_valid_i && (class_i == ClassInOrder));
    increment[PcRxReordered]    = cell_len_t'(class_valid_i && (class_i == ClassReordered));
    increment[PcRxDuplicate]    = cell_len_t'(class_valid_i && (class_i == ClassDuplicate));
    increment[PcRxBeyond]       = cell_len_t'(class_valid_i && (class_i == ClassBeyond));
    increment[PcHeaderError]    = cell_len_t'(rx_event_i.header_error);
    increment[PcFramingError]   = cell_len_t'(rx_event_i.framing_error);
    increment[PcCrcError]       = cell_len_t'(rx_event_i.crc_error);
    increment[PcStaleEpoch]     = cell_len_t'(rx_event_i.stale);
    increment[PcMisdelivered]   = cell_len_t'(rx_event_i.misdelivered);
    increment[PcRxCells]        = cell_len_t'(rx_event_i.received);
    increment[PcOverrun]        = cell_len_t'(bank_event_i.overrun);
    increment[PcLateMerge]      = cell_len_t'(bank_event_i.late_merge);
  end

  assign copy = ({NumPortCounters{copy_tx_i}} & TxGroup) |
      ({NumPortCounters{copy_class_i}} & ClassGroup) | ({NumPortCounters{copy_rx_i}} & RxGroup) |
      ({NumPortCounters{copy_bank_i}} & BankGroup);

  // counters, each copied before its own increment of the copy cycle
  // The carry is copied along, so a snapshot owes the same carry.
  always_ff @(posedge clk_i) begin
    for (int id = 0; id < NumPortCounters; id++) begin
      if (wipe_live_i) begin
        live_q[id] <= '0;
      end else begin
        {live_q[id].carry, live_q[id].low} <= {1'b0, live_q[id].low} + (LowBits + 1)'(increment[id]);
        live_q[id].high <= live_q[id].high + PortHighBits'(live_q[id].carry);
      end
      if (wipe_snap_i) begin
        snap_q[id] <= '0;
      end else if (copy[id]) begin
        snap_q[id] <= live_q[id];
      end
    end
  end

  // the boundary test on the arrival cycle is made by the caller
  logic unused_arrival;

  assign unused_arrival = ^rx_event_i.arrival_cycle;

  // table read, one select bit set at most
  always_comb begin
    read_count_o = '0;
    for (int id = 0; id < NumPortCounters; id++) begin
      read_count_o |= (read_live_i[id] ? live_q[id] : '0) | (read_snap_i[id] ? snap_q[id] : '0);
    end
  end

  `JTG_ASSERT_STATIC(GroupsCoverEveryCounter, (TxGroup | ClassGroup | RxGroup | BankGroup) == '1)
  `JTG_ASSERT_KNOWN(EventsKnown, {tx_event_i.sent, tx_event_i.dropped, tx_event_i.credit_overflow,
                                  rx_event_i.received, bank_event_i})
  `JTG_ASSERT(OneReadSelect, $onehot0({read_live_i, read_snap_i}))
  `JTG_ASSERT(TxLengthKnown, tx_event_i.sent |-> !$isunknown(tx_event_i.length))

endmodule
