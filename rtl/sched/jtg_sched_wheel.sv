`include "jtg_assert.svh"

module jtg_sched_wheel
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
#(
    parameter int unsigned FLOWS_PER_PORT = 512,
    localparam int unsigned FlowBits = $clog2(FLOWS_PER_PORT),
    localparam int unsigned LinkPorts = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     start_i,
    input  logic                                     live_next_i,
    // placement of one cell
    input  logic                                     place_i,
    input  logic     [   FlowBits-1:0]               place_flow_i,
    input  channel_t                                 place_channel_i,
    input  cycle_t                                   place_due_i,
    // slot lists handed to the wheel queues, registered
    output logic     [NumChannels-1:0]               merge_valid_o,
    output logic     [NumChannels-1:0][FlowBits-1:0] merge_head_o,
    output logic     [NumChannels-1:0][FlowBits-1:0] merge_second_o,
    output logic     [NumChannels-1:0][FlowBits-1:0] merge_tail_o,
    output cycle_t                                   merge_due_o,
    // next pointer writes and the migration walk read
    output logic     [  LinkPorts-1:0]               link_write_o,
    output logic     [  LinkPorts-1:0][FlowBits-1:0] link_flow_o,
    output logic     [  LinkPorts-1:0][FlowBits-1:0] link_next_o,
    output logic                                     walk_o,
    output logic     [   FlowBits-1:0]               walk_flow_o,
    input  logic     [   FlowBits-1:0]               walk_next_i,
    output logic                                     migrating_o
);

  // second is meaningful once the list holds two cells
  typedef struct packed {
    logic                valid;
    logic [FlowBits-1:0] head;
    logic [FlowBits-1:0] second;
    logic [FlowBits-1:0] tail;
  } slot_list_t;

  typedef slot_list_t [NumChannels-1:0] slot_word_t;

  typedef struct packed {
    logic [FlowBits-1:0] head;
    logic [FlowBits-1:0] tail;
  } coarse_word_t;

  typedef struct packed {
    channel_t                 channel;
    logic [RangeSlotBits-1:0] slot;
  } slot_info_t;

  localparam int unsigned SlotWordBits = $bits(slot_word_t);
  localparam int unsigned LinkFine = 0;
  localparam int unsigned LinkMigrate = 1;
  localparam int unsigned LinkCoarse = 2;
  localparam int unsigned LinkAppend = 3;
  localparam block_t InitialOpenBlock = block_t'(FineRanges) - block_t'(2);
  localparam block_t CoarseReachBlocks = block_t'(CoarseSlots) + block_t'(FineRanges) - block_t'(1);
  localparam cycle_t AheadLead = cycle_t'(ScanLead) + (cycle_t'(FineRanges) - cycle_t'(2)) * cycle_t'(RangeSlots);

  // scan slot and the migration look-ahead, copies of the run cycle
  cycle_t scan_slot;
  cycle_t ahead_slot;
  block_t scan_block;
  block_t ahead_block;
  block_t open_block_q;
  block_t migrate_block_q;

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (cycle_t'(ScanLead))
  ) u_scan_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(scan_slot)
  );

  jtg_run_cycle #(
      .FLOWS_PER_PORT(FLOWS_PER_PORT),
      .LEAD          (AheadLead)
  ) u_ahead_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .count_o(ahead_slot)
  );

  assign scan_block  = scan_slot[CycleBits-1:RangeSlotBits];
  assign ahead_block = ahead_slot[CycleBits-1:RangeSlotBits];

  // The scan runs while the run is live from the first scan slot on. The slot counts up by one
  // from below it, so an equality in the cycle before finds it. The read enables are registered,
  // and a start never opens a scan, so the next range is the present one or the one after.
  logic scan_q;
  logic scan_d;
  logic [RangeBits-1:0] scan_range_d;
  logic [FineRanges-1:0] range_scan_d;
  logic [FineRanges-1:0] range_scan_q;

  assign scan_d = live_next_i && (scan_q || (!start_i && scan_slot == ScanFirstSlot - 1'b1));
  assign scan_range_d = scan_slot[FineSlotBits-1:RangeSlotBits] +
      RangeBits'(&scan_slot[RangeSlotBits-1:0]);

  always_comb begin
    for (int range = 0; range < FineRanges; range++) begin
      range_scan_d[range] = scan_d && scan_range_d == RangeBits'(range);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q       <= 1'b0;
      range_scan_q <= '0;
    end else begin
      scan_q       <= scan_d;
      range_scan_q <= range_scan_d;
    end
  end

  // The live read and the clear use a one-hot of the scan slot that rotates every cycle. It
  // follows a start a cycle late, so the cycle after a start takes the load slot directly. The
  // flags have a copy for every 32 slots to keep their fanout low.
  localparam int unsigned ScanGroupSlots = 32;
  localparam int unsigned ScanGroups = (FineSlots + ScanGroupSlots - 1) / ScanGroupSlots;
  localparam logic [FineSlotBits-1:0] ScanLoadSlot =
      FineSlotBits'(run_start_cycle(FLOWS_PER_PORT) + cycle_t'(ScanLead));
  localparam logic [FineSlots-1:0] ScanResetHot = FineSlots'(1) << FineSlotBits'(ScanLead);
  localparam logic [FineSlots-1:0] ScanLoadNextHot = FineSlots'(1) << (ScanLoadSlot + 1'b1);

  logic [FineSlots-1:0] scan_hot_q;
  logic [ScanGroups-1:0] scan_loaded_q;
  logic [ScanGroups-1:0] scan_clear_q;
  logic scan_load_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_hot_q        <= ScanResetHot;
      scan_loaded_q     <= '0;
      scan_clear_q      <= '0;
      scan_load_clear_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < FineSlots; slot++) begin
        scan_hot_q[slot] <= scan_loaded_q[slot/ScanGroupSlots] ? ScanLoadNextHot[slot] :
            scan_hot_q[(slot+FineSlots-1)%FineSlots];
      end
      scan_loaded_q     <= {ScanGroups{start_i}};
      scan_clear_q      <= {ScanGroups{scan_d && !start_i}};
      scan_load_clear_q <= scan_d && start_i;
    end
  end

  // slot live bits stand in for the list valid bits of a whole slot
  logic [FineSlots-1:0] fine_live_q;
  logic [FineSlots-1:0] fine_live_set;
  logic [FineSlots-1:0] fine_live_clear;
  logic [CoarseSlots-1:0] coarse_live_q;
  logic [CoarseSlots-1:0] coarse_live_set;
  logic [CoarseSlots-1:0] coarse_live_clear;

  // fine ranges
  logic [FineRanges-1:0] range_read;
  logic [FineRanges-1:0][RangeSlotBits-1:0] range_read_addr;
  logic [FineRanges-1:0] range_write;
  logic [FineRanges-1:0][RangeSlotBits-1:0] range_write_addr;
  slot_word_t [FineRanges-1:0] range_write_data;
  slot_word_t [FineRanges-1:0] range_place_data;
  slot_word_t [FineRanges-1:0] range_scan_data;

  // the write of the previous cycle, for a read that collided with it
  logic [FineRanges-1:0] last_write_q;
  logic [FineRanges-1:0][RangeSlotBits-1:0] last_write_addr_q;
  slot_word_t [FineRanges-1:0] last_write_data_q;

  for (genvar range = 0; range < FineRanges; range++) begin : g_range
    logic [RangeSlotBits-1:0] scan_addr;

    assign scan_addr = scan_slot[RangeSlotBits-1:0];

    jtg_ram_1r1w #(
        .DEPTH(RangeSlots),
        .WIDTH(SlotWordBits),
        .COLLISION_OK(1'b1)
    ) u_scan_copy (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (range_scan_q[range]),
        .read_addr_i (scan_addr),
        .read_data_o (range_scan_data[range]),
        .write_i     (range_write[range]),
        .write_addr_i(range_write_addr[range]),
        .write_data_i(range_write_data[range])
    );

    jtg_ram_1r1w #(
        .DEPTH(RangeSlots),
        .WIDTH(SlotWordBits),
        .COLLISION_OK(1'b1)
    ) u_place_copy (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (range_read[range]),
        .read_addr_i (range_read_addr[range]),
        .read_data_o (range_place_data[range]),
        .write_i     (range_write[range]),
        .write_addr_i(range_write_addr[range]),
        .write_data_i(range_write_data[range])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_write_q[range] <= 1'b0;
      end else begin
        last_write_q[range] <= range_write[range];
      end
    end

    always_ff @(posedge clk_i) begin
      last_write_addr_q[range] <= range_write_addr[range];
      last_write_data_q[range] <= range_write_data[range];
    end

    `JTG_ASSERT(
        ScanNeverMeetsWrite,
        !(range_scan_q[range] && range_write[range] && range_write_addr[range] == scan_addr))
  end

  // append one flow to a channel list of a slot word read a cycle ago
  function automatic slot_word_t slot_append(slot_word_t word, channel_t channel,
                                             logic [FlowBits-1:0] flow);
    slot_word_t updated;
    updated = word;
    if (!word[channel].valid) begin
      updated[channel].valid = 1'b1;
      updated[channel].head  = flow;
    end else if (word[channel].head == word[channel].tail) begin
      updated[channel].second = flow;
    end
    updated[channel].tail = flow;
    return updated;
  endfunction

  // routing of a placement
  logic   place_fine;
  logic   place_coarse;
  logic   place_append;
  block_t place_block;
  logic   migrate_active_q;
  logic   migrate_drain_q;

  assign place_block = place_due_i[CycleBits-1:RangeSlotBits];
  assign place_fine = place_i && !block_lt(open_block_q, place_block);
  // The migrating block lies one past the open block, and equals it in the drain cycle, so the
  // append test needs no compare with the open block.
  assign place_append = place_i && migrate_active_q && !migrate_drain_q &&
                        (place_block == migrate_block_q);
  assign place_coarse = place_i && !place_fine && !place_append;

  // placement into a fine slot, read then write
  logic place_fine_q;
  logic [FlowBits-1:0] place_flow_q;
  channel_t place_channel_q;
  logic [FineSlotBits-1:0] place_slot_q;
  logic place_live_q;
  slot_word_t place_word;
  slot_word_t place_word_new;
  logic [RangeBits-1:0] place_range_q;
  logic place_chain_q;
  logic place_chain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_fine_q <= 1'b0;
    end else begin
      place_fine_q <= place_fine && !clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_chain_q <= 1'b0;
    end else begin
      place_chain_q <= place_chain;
    end
  end

  always_ff @(posedge clk_i) begin
    place_flow_q    <= place_flow_i;
    place_channel_q <= place_channel_i;
    place_slot_q    <= place_due_i[FineSlotBits-1:0];
    place_range_q   <= place_due_i[FineSlotBits-1:RangeSlotBits];
    place_live_q    <= fine_live_q[place_due_i[FineSlotBits-1:0]];
  end

  always_comb begin
    if (place_chain_q) begin
      place_word = last_write_data_q[place_range_q];
    end else if (place_live_q) begin
      place_word = range_place_data[place_range_q];
    end else begin
      place_word = '0;
    end
    place_word_new = slot_append(place_word, place_channel_q, place_flow_q);
  end

  // migration pipeline: walk, slot info, fine read, fine write
  logic walk_valid_q;
  logic [FlowBits-1:0] walk_flow_q;
  logic migrate_info_q;
  logic [FlowBits-1:0] migrate_info_flow_q;
  logic migrate_fine_q;
  logic [FlowBits-1:0] migrate_flow_q;
  channel_t migrate_channel_q;
  logic [RangeSlotBits-1:0] migrate_slot_q;
  logic migrate_live_q;
  slot_info_t info_read_data;
  slot_word_t migrate_word;
  slot_word_t migrate_word_new;
  logic [RangeBits-1:0] migrate_range;
  logic migrate_chain;
  logic migrate_chain_q;

  assign migrate_range = migrate_block_q[RangeBits-1:0];

  // direct append, read from the placement registers a cycle after its placement
  logic append_read_q;
  logic append_chain;

  // A placement whose slot is written in its read cycle takes the written word a cycle later.
  // The address compare is registered, so the word select that feeds the link and range writes
  // starts at a flop. The chain compares take the fine writes from the write stage registers, a
  // migration write ahead of a placement write in its range, as the range ports do.
  logic place_range_migrating;

  assign place_range_migrating = migrate_fine_q &&
      migrate_range == place_due_i[FineSlotBits-1:RangeSlotBits];
  assign place_chain = place_range_migrating ?
      migrate_slot_q == place_due_i[RangeSlotBits-1:0] :
      place_fine_q && place_range_q == place_due_i[FineSlotBits-1:RangeSlotBits] &&
      place_slot_q[RangeSlotBits-1:0] == place_due_i[RangeSlotBits-1:0];
  assign migrate_chain = migrate_fine_q ? migrate_slot_q == info_read_data.slot :
      place_fine_q && place_range_q == migrate_range &&
      place_slot_q[RangeSlotBits-1:0] == info_read_data.slot;
  assign append_chain = migrate_fine_q ? migrate_slot_q == place_slot_q[RangeSlotBits-1:0] :
      place_fine_q && place_range_q == migrate_range;

  always_comb begin
    if (migrate_chain_q) begin
      migrate_word = last_write_data_q[migrate_range];
    end else if (migrate_live_q) begin
      migrate_word = range_place_data[migrate_range];
    end else begin
      migrate_word = '0;
    end
    migrate_word_new = slot_append(migrate_word, migrate_channel_q, migrate_flow_q);
  end

  // range ports
  logic [FineSlotBits-1:0] migrate_fine_slot;

  assign migrate_fine_slot = {migrate_range, info_read_data.slot};

  always_comb begin
    range_read       = '0;
    range_read_addr  = '0;
    range_write      = '0;
    range_write_addr = '0;
    range_write_data = '0;
    if (append_read_q) begin
      range_read[migrate_range] = 1'b1;
      range_read_addr[migrate_range] = place_slot_q[RangeSlotBits-1:0];
    end
    if (place_fine) begin
      range_read[place_due_i[FineSlotBits-1:RangeSlotBits]] = 1'b1;
      range_read_addr[place_due_i[FineSlotBits-1:RangeSlotBits]] = place_due_i[RangeSlotBits-1:0];
    end
    if (migrate_info_q) begin
      range_read[migrate_range] = 1'b1;
      range_read_addr[migrate_range] = info_read_data.slot;
    end
    if (place_fine_q) begin
      range_write[place_range_q] = 1'b1;
      range_write_addr[place_range_q] = place_slot_q[RangeSlotBits-1:0];
      range_write_data[place_range_q] = place_word_new;
    end
    if (migrate_fine_q) begin
      range_write[migrate_range] = 1'b1;
      range_write_addr[migrate_range] = migrate_slot_q;
      range_write_data[migrate_range] = migrate_word_new;
    end
  end

  // fine live bits
  always_comb begin
    fine_live_set   = '0;
    fine_live_clear = '0;
    if (place_fine_q) fine_live_set[place_slot_q] = 1'b1;
    if (migrate_fine_q) fine_live_set[{migrate_range, migrate_slot_q}] = 1'b1;
    for (int slot = 0; slot < FineSlots; slot++) begin
      fine_live_clear[slot] = scan_clear_q[slot/ScanGroupSlots] && scan_hot_q[slot];
    end
    if (scan_load_clear_q) fine_live_clear[ScanLoadSlot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_live_q <= '0;
    end else if (clear_i) begin
      fine_live_q <= '0;
    end else begin
      fine_live_q <= (fine_live_q | fine_live_set) & ~fine_live_clear;
    end
  end

  // coarse wheel
  logic coarse_read;
  logic [CoarseSlotBits-1:0] coarse_read_addr;
  coarse_word_t coarse_read_data;
  logic coarse_write;
  logic [CoarseSlotBits-1:0] coarse_write_addr;
  coarse_word_t coarse_write_data;
  logic place_coarse_q;
  logic [CoarseSlotBits-1:0] place_coarse_slot_q;
  logic place_coarse_live_q;
  logic coarse_last_write_q;
  logic [CoarseSlotBits-1:0] coarse_last_addr_q;
  coarse_word_t coarse_last_data_q;
  logic coarse_forward_migrate_q;
  logic coarse_forward_place_q;
  logic coarse_forward;
  logic coarse_old_valid;
  coarse_word_t coarse_old;
  logic migrate_pending_q;
  logic migrate_start;
  logic migrate_load_q;
  logic migrate_load_live_q;
  logic [CoarseSlotBits-1:0] migrate_coarse_slot;

  assign migrate_coarse_slot = migrate_block_q[CoarseSlotBits-1:0];
  assign migrate_start = migrate_pending_q && !place_coarse && !clear_i;
  assign coarse_read = place_coarse || migrate_start;
  assign coarse_read_addr = place_coarse ? place_block[CoarseSlotBits-1:0] : migrate_coarse_slot;

  jtg_ram_1r1w #(
      .DEPTH(CoarseSlots),
      .WIDTH($bits(coarse_word_t)),
      .COLLISION_OK(1'b1)
  ) u_coarse (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (coarse_read),
      .read_addr_i (coarse_read_addr),
      .read_data_o (coarse_read_data),
      .write_i     (coarse_write),
      .write_addr_i(coarse_write_addr),
      .write_data_i(coarse_write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_coarse_q      <= 1'b0;
      coarse_last_write_q <= 1'b0;
      migrate_load_q      <= 1'b0;
    end else begin
      place_coarse_q      <= place_coarse && !clear_i;
      coarse_last_write_q <= coarse_write;
      migrate_load_q      <= migrate_start;
    end
  end

  always_ff @(posedge clk_i) begin
    place_coarse_slot_q <= place_block[CoarseSlotBits-1:0];
    place_coarse_live_q <= coarse_live_q[place_block[CoarseSlotBits-1:0]];
    migrate_load_live_q <= coarse_live_q[migrate_coarse_slot] ||
                           (coarse_write && coarse_write_addr == migrate_coarse_slot);
    coarse_last_addr_q <= coarse_write_addr;
    coarse_last_data_q <= coarse_write_data;
  end

  // The collision compares of a coarse read are made a cycle early, against the migrating slot,
  // which a load keeps, and against the slot of the placement's due.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_forward_migrate_q <= 1'b0;
      coarse_forward_place_q   <= 1'b0;
    end else begin
      coarse_forward_migrate_q <= coarse_write && coarse_write_addr == migrate_coarse_slot;
      coarse_forward_place_q   <= coarse_write &&
          coarse_write_addr == place_block[CoarseSlotBits-1:0];
    end
  end

  assign coarse_forward = migrate_load_q ? coarse_forward_migrate_q : coarse_forward_place_q;

  // list found by a coarse read, forwarded from the write it collided with
  logic [CoarseSlotBits-1:0] coarse_read_slot;

  assign coarse_read_slot = migrate_load_q ? migrate_coarse_slot : place_coarse_slot_q;

  always_comb begin
    coarse_old = coarse_read_data;
    coarse_old_valid = migrate_load_q ? migrate_load_live_q : place_coarse_live_q;
    if (coarse_forward) begin
      coarse_old = coarse_last_data_q;
      coarse_old_valid = 1'b1;
    end
  end

  assign coarse_write = place_coarse_q;
  assign coarse_write_addr = place_coarse_slot_q;
  assign coarse_write_data = '{
          head: coarse_old_valid ? coarse_old.head : place_flow_q,
          tail: place_flow_q
      };

  always_comb begin
    coarse_live_set   = '0;
    coarse_live_clear = '0;
    if (coarse_write) coarse_live_set[coarse_write_addr] = 1'b1;
    if (migrate_start) coarse_live_clear[migrate_coarse_slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_live_q <= '0;
    end else if (clear_i) begin
      coarse_live_q <= '0;
    end else begin
      coarse_live_q <= (coarse_live_q | coarse_live_set) & ~coarse_live_clear;
    end
  end

  // slot of each flow waiting in a coarse list
  logic info_read;
  slot_info_t info_write_data;

  assign info_read = walk_valid_q;
  assign info_write_data = '{channel: place_channel_i, slot: place_due_i[RangeSlotBits-1:0]};

  jtg_ram_1r1w #(
      .DEPTH(FLOWS_PER_PORT),
      .WIDTH($bits(slot_info_t))
  ) u_slot_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (info_read),
      .read_addr_i (walk_flow_q),
      .read_data_o (info_read_data),
      .write_i     (place_coarse || place_append),
      .write_addr_i(place_flow_i),
      .write_data_i(info_write_data)
  );

  // migrating list, held in flops while it is walked
  logic [FlowBits-1:0] list_tail_q;
  logic list_load;
  logic [FlowBits-1:0] list_head;
  logic [FlowBits-1:0] list_tail;
  logic append_join;
  logic append_direct;
  logic walk_valid_d;
  logic [FlowBits-1:0] walk_flow_d;
  logic migrate_done;
  logic migrate_next;

  assign list_load = migrate_load_q && coarse_old_valid;
  assign list_head = coarse_old.head;
  assign list_tail = migrate_load_q ? coarse_old.tail : list_tail_q;

  // An append joins the list only while the walker still has it to walk. Once the walker is idle
  // an append goes straight to the fine stages, so appends at line rate cannot hold the block shut.
  assign append_join = place_append && (walk_valid_q || list_load);
  assign append_direct = place_append && !append_join;

  // The walker follows the list one entry a cycle and stops after its tail. A list is loaded only
  // while the walker is idle, so a walking cycle compares with the held tail.
  always_comb begin
    walk_valid_d = walk_valid_q;
    walk_flow_d  = walk_flow_q;
    if (walk_valid_q) begin
      if (walk_flow_q != list_tail_q) begin
        walk_flow_d = walk_next_i;
      end else if (place_append) begin
        walk_flow_d = place_flow_i;
      end else begin
        walk_valid_d = 1'b0;
      end
    end else if (list_load) begin
      walk_valid_d = 1'b1;
      walk_flow_d  = list_head;
    end
  end

  assign walk_o = walk_valid_q;
  assign walk_flow_o = walk_flow_q;
  // The block opens with a fine read and a write still in flight. The migration stays active for
  // one more cycle, in which its last write lands.
  assign migrate_done = migrate_active_q && !migrate_drain_q && !migrate_load_q && !walk_valid_q &&
                        !place_append;
  // the next block migrates once the previous one is done and its range is free
  assign migrate_next = scan_q && !migrate_active_q && !migrate_pending_q && !block_lt(
      ahead_block, open_block_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_block_q      <= InitialOpenBlock;
      migrate_block_q   <= '0;
      migrate_pending_q <= 1'b0;
      migrate_active_q  <= 1'b0;
      migrate_drain_q   <= 1'b0;
      walk_valid_q      <= 1'b0;
      migrate_info_q    <= 1'b0;
      append_read_q     <= 1'b0;
      migrate_fine_q    <= 1'b0;
    end else if (clear_i) begin
      open_block_q      <= InitialOpenBlock;
      migrate_pending_q <= 1'b0;
      migrate_active_q  <= 1'b0;
      migrate_drain_q   <= 1'b0;
      walk_valid_q      <= 1'b0;
      migrate_info_q    <= 1'b0;
      append_read_q     <= 1'b0;
      migrate_fine_q    <= 1'b0;
    end else begin
      if (migrate_next) begin
        migrate_pending_q <= 1'b1;
        migrate_block_q   <= open_block_q + block_t'(1);
      end else if (migrate_start) begin
        migrate_pending_q <= 1'b0;
        migrate_active_q  <= 1'b1;
      end else if (migrate_done) begin
        open_block_q <= migrate_block_q;
      end else if (migrate_drain_q) begin
        migrate_active_q <= 1'b0;
      end
      migrate_drain_q <= migrate_done;
      walk_valid_q    <= walk_valid_d;
      migrate_info_q  <= walk_valid_q;
      append_read_q   <= append_direct;
      migrate_fine_q  <= migrate_info_q || append_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_join) begin
      list_tail_q <= place_flow_i;
    end else begin
      list_tail_q <= list_tail;
    end
    walk_flow_q         <= walk_flow_d;
    migrate_info_flow_q <= walk_flow_q;
    if (append_read_q) begin
      migrate_flow_q    <= place_flow_q;
      migrate_channel_q <= place_channel_q;
      migrate_slot_q    <= place_slot_q[RangeSlotBits-1:0];
      migrate_chain_q   <= append_chain;
      migrate_live_q    <= place_live_q || place_chain_q;
    end else begin
      migrate_flow_q    <= migrate_info_flow_q;
      migrate_channel_q <= info_read_data.channel;
      migrate_slot_q    <= info_read_data.slot;
      migrate_chain_q   <= migrate_chain;
      migrate_live_q    <= fine_live_q[migrate_fine_slot];
    end
  end

  assign migrating_o = migrate_active_q || migrate_pending_q;

  // next pointer writes
  always_comb begin
    link_write_o = '0;
    link_flow_o = '0;
    link_next_o = '0;
    link_write_o[LinkFine] = place_fine_q && place_word[place_channel_q].valid;
    link_flow_o[LinkFine] = place_word[place_channel_q].tail;
    link_next_o[LinkFine] = place_flow_q;
    link_write_o[LinkMigrate] = migrate_fine_q && migrate_word[migrate_channel_q].valid;
    link_flow_o[LinkMigrate] = migrate_word[migrate_channel_q].tail;
    link_next_o[LinkMigrate] = migrate_flow_q;
    link_write_o[LinkCoarse] = place_coarse_q && coarse_old_valid && !migrate_load_q;
    link_flow_o[LinkCoarse] = coarse_old.tail;
    link_next_o[LinkCoarse] = place_flow_q;
    link_write_o[LinkAppend] = append_join;
    link_flow_o[LinkAppend] = list_tail;
    link_next_o[LinkAppend] = place_flow_i;
  end

  // scanner output
  logic scan_read_q;
  logic [RangeBits-1:0] scan_range_q;
  logic scan_live_q;
  cycle_t scan_due_q;
  slot_word_t scan_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_read_q   <= 1'b0;
      merge_valid_o <= '0;
    end else begin
      scan_read_q <= scan_q && !clear_i;
      for (int channel = 0; channel < NumChannels; channel++) begin
        merge_valid_o[channel] <= scan_read_q && scan_live_q && scan_word[channel].valid && !clear_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scan_range_q <= scan_slot[FineSlotBits-1:RangeSlotBits];
    scan_live_q  <= scan_loaded_q[0] ? fine_live_q[ScanLoadSlot] : |(fine_live_q & scan_hot_q);
    scan_due_q   <= scan_slot;
    merge_due_o  <= scan_due_q;
    for (int channel = 0; channel < NumChannels; channel++) begin
      merge_head_o[channel]   <= scan_word[channel].head;
      merge_second_o[channel] <= scan_word[channel].second;
      merge_tail_o[channel]   <= scan_word[channel].tail;
    end
  end

  assign scan_word = range_scan_data[scan_range_q];

  // placement and migration never stall and never share a range
  `JTG_ASSERT(FinePlacementAhead, place_fine && scan_q |-> cycle_le(scan_slot + cycle_t'(2),
                                                                    place_due_i))
  `JTG_ASSERT(FinePlacementOpen, place_fine && scan_q |-> !block_lt(place_block, scan_block))
  `JTG_ASSERT(CoarseWithinReach, place_coarse && scan_q |-> block_lt(place_block - scan_block,
                                                                     CoarseReachBlocks))
  `JTG_ASSERT(CoarseNotMigrating,
              place_coarse && migrate_active_q |-> place_block != migrate_block_q)
  `JTG_ASSERT(
      PlaceChainInStep,
      place_chain_q == (last_write_q[place_range_q] && last_write_addr_q[place_range_q] == place_slot_q[RangeSlotBits-1:0]))
  `JTG_ASSERT(
      MigrateChainInStep,
      migrate_fine_q |-> migrate_chain_q == (last_write_q[migrate_range] && last_write_addr_q[migrate_range] == migrate_slot_q))
  `JTG_ASSERT(OneRangeWriter, !(place_fine_q && migrate_fine_q && place_range_q == migrate_range))
  `JTG_ASSERT(MigrationStartsSoon, migrate_pending_q |-> ##[0:3] !migrate_pending_q)
  `JTG_ASSERT(MigrationBeforeScan, scan_q && (migrate_active_q || migrate_pending_q) |-> block_lt(
                                   scan_block, migrate_block_q))
  `JTG_ASSERT(OpenBeforeScan, scan_q |-> !block_lt(open_block_q, scan_block))
  `JTG_ASSERT(MigrationLandsAhead, migrate_fine_q && scan_q |-> cycle_lt(
                                   scan_slot, {migrate_block_q, migrate_slot_q}))
  `JTG_ASSERT(MigrationFindsList, migrate_fine_q && !migrate_chain_q && !migrate_live_q |->
                                  !fine_live_q[{migrate_range, migrate_slot_q}])
  `JTG_ASSERT(OneMigrationRead, !(append_read_q && migrate_info_q))
  `JTG_ASSERT(AppendReadAlone, append_read_q && place_fine |->
                               place_due_i[FineSlotBits-1:RangeSlotBits] != migrate_range)
  `JTG_ASSERT_KNOWN(MergeKnown, merge_valid_o)
  `JTG_ASSERT(AheadInStep, ahead_slot == scan_slot + AheadLead - cycle_t'(ScanLead))
  `JTG_ASSERT(MigrationOneAhead, migrate_active_q |->
                                 migrate_block_q == open_block_q + block_t'(!migrate_drain_q))
  `JTG_ASSERT(AppendNeverFine, !(place_append && place_fine))
  `JTG_ASSERT(LoadWhileWalkIdle, migrate_load_q |-> !walk_valid_q)
  `JTG_ASSERT(CoarseForwardInStep,
              coarse_forward == (coarse_last_write_q && coarse_last_addr_q == coarse_read_slot))

  // scan one-hot and its flags in step with the scan slot
  `JTG_ASSERT(ScanHotInStep, !scan_loaded_q[0] |->
                             scan_hot_q == FineSlots'(1) << scan_slot[FineSlotBits-1:0])
  `JTG_ASSERT(ScanLoadedSlot, scan_loaded_q[0] |-> scan_slot[FineSlotBits-1:0] == ScanLoadSlot)
  `JTG_ASSERT(ScanLoadedCopies, scan_loaded_q == {ScanGroups{scan_loaded_q[0]}})
  `JTG_ASSERT(ScanClearInStep, scan_clear_q == {ScanGroups{scan_q && !scan_loaded_q[0]}} &&
                               scan_load_clear_q == (scan_q && scan_loaded_q[0]))

endmodule
