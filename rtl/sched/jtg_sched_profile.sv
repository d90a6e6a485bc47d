`include "jtg_assert.svh"

module jtg_sched_profile
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sweep_i,
    input  logic     [ProfileBits-1:0] sweep_index_i,
    input  logic                       apply_i,
    // formation read, data in the next cycle from the table active then
    input  logic                       form_read_i,
    input  logic     [ProfileBits-1:0] form_index_i,
    output logic     [ GapIntBits-1:0] form_spread_o,
    output profile_t                   form_profile_o,
    // table operation, index 0 to 63 shadow and 64 to 127 active
    input  logic                       table_i,
    input  logic                       table_write_i,
    input  logic     [  ProfileBits:0] table_index_i,
    input  profile_t                   table_data_i,
    output logic                       table_done_o,
    output logic                       table_error_o,
    output profile_t                   table_data_o
);

  // Each entry sits in one of two RAMs. loc names the RAM holding the active
  // entry, and mirror marks a shadow entry that still equals the active one.
  // An apply swaps only the entries written since the last apply, so the
  // copy-back of the active table into the shadow needs no RAM cycles.
  logic [NumProfiles-1:0] loc_q;
  logic [NumProfiles-1:0] mirror_q;
  logic [NumProfiles-1:0] loc_next;
  logic [NumProfiles-1:0] mirror_next;

  always_comb begin
    loc_next    = loc_q;
    mirror_next = mirror_q;
    if (apply_i) begin
      loc_next    = loc_q ^ ~mirror_q;
      mirror_next = '1;
    end
  end

  // table operations wait for a cycle without a formation read
  logic pending_q;
  logic pending_write_q;
  logic [ProfileBits:0] pending_index_q;
  profile_t pending_data_q;
  logic table_go;
  logic table_bad;
  logic [ProfileBits-1:0] entry;
  logic shadow_write;
  logic table_read;
  logic table_read_bank;

  assign entry = pending_index_q[ProfileBits-1:0];
  assign table_bad = pending_write_q && pending_index_q[ProfileBits];
  assign table_go = pending_q && (pending_write_q || !form_read_i) && !sweep_i;
  assign shadow_write = table_go && pending_write_q && !table_bad;
  assign table_read = table_go && !pending_write_q;
  assign table_read_bank = (pending_index_q[ProfileBits] || mirror_next[entry]) ?
                           loc_next[entry] : !loc_next[entry];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      loc_q     <= '0;
      mirror_q  <= '1;
    end else begin
      loc_q    <= loc_next;
      mirror_q <= mirror_next;
      if (shadow_write) begin
        mirror_q[entry] <= 1'b0;
      end
      if (table_i) begin
        pending_q <= 1'b1;
      end else if (table_go) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_i) begin
      pending_write_q <= table_write_i;
      pending_index_q <= table_index_i;
      pending_data_q  <= table_data_i;
    end
  end

  // two banks
  profile_t bank_data[2];
  logic [1:0] bank_read;
  logic [1:0][ProfileBits-1:0] bank_read_addr;
  logic [1:0] bank_write;
  logic [1:0][ProfileBits-1:0] bank_write_addr;
  profile_t [1:0] bank_write_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_comb begin
      bank_read[bank]       = form_read_i || (table_read && table_read_bank == bank[0]);
      bank_read_addr[bank]  = form_read_i ? form_index_i : entry;
      bank_write[bank]      = sweep_i || (shadow_write && !loc_next[entry] == bank[0]);
      bank_write_addr[bank] = sweep_i ? sweep_index_i : entry;
      bank_write_data[bank] = sweep_i ? '0 : pending_data_q;
    end

    // A formation reads both banks while a shadow write may hit the same
    // entry of the bank not in use, whose data is then discarded.
    jtg_ram_1r1w #(
        .DEPTH(NumProfiles),
        .WIDTH($bits(profile_t)),
        .COLLISION_OK(1'b1)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (bank_read[bank]),
        .read_addr_i (bank_read_addr[bank]),
        .read_data_o (bank_data[bank]),
        .write_i     (bank_write[bank]),
        .write_addr_i(bank_write_addr[bank]),
        .write_data_i(bank_write_data[bank])
    );
  end

  // integer part of B in flops, read in the formation cycle itself
  logic [GapIntBits-1:0] spread_q[2][NumProfiles];

  for (genvar bank = 0; bank < 2; bank++) begin : g_spread
    always_ff @(posedge clk_i) begin
      if (bank_write[bank]) begin
        spread_q[bank][bank_write_addr[bank]] <= bank_write_data[bank].gap_b[GapBits-1:FracBits];
      end
    end
  end

  // the bank of the entry in the table active in the next cycle, after an apply of this one
  logic form_bank;
  logic [GapIntBits-1:0] spread_low;
  logic [GapIntBits-1:0] spread_high;

  assign form_bank     = loc_next[form_index_i];
  assign spread_low    = spread_q[0][form_index_i];
  assign spread_high   = spread_q[1][form_index_i];
  assign form_spread_o = form_bank ? spread_high : spread_low;

  // formation data from the table active in the cycle after the read
  logic table_read_q;
  logic table_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_done_o  <= 1'b0;
      table_error_o <= 1'b0;
      table_read_q  <= 1'b0;
    end else begin
      table_done_o  <= table_go;
      table_error_o <= table_go && table_bad;
      table_read_q  <= table_read;
    end
  end

  // The bank register has a copy for each group of fields it selects, because one register
  // would drive all 148 bits of the record.
  logic form_bank_kind_q;
  logic form_bank_a_q;
  logic form_bank_b_q;
  logic form_bank_step_q;

  always_ff @(posedge clk_i) begin
    if (form_read_i) begin
      form_bank_kind_q <= form_bank;
      form_bank_a_q    <= form_bank;
      form_bank_b_q    <= form_bank;
      form_bank_step_q <= form_bank;
    end
    table_bank_q <= table_read_bank;
  end

  always_comb begin
    form_profile_o.kind   = bank_data[form_bank_kind_q].kind;
    form_profile_o.length = bank_data[form_bank_kind_q].length;
    form_profile_o.burst  = bank_data[form_bank_kind_q].burst;
    form_profile_o.gap_a  = bank_data[form_bank_a_q].gap_a;
    form_profile_o.gap_b  = bank_data[form_bank_b_q].gap_b;
    form_profile_o.step   = bank_data[form_bank_step_q].step;
  end
  assign table_data_o = table_read_q ? bank_data[table_bank_q] : '0;

  `JTG_ASSERT(TableNotBusy, table_i |-> !pending_q)
  `JTG_ASSERT(ReadPortShared, !(form_read_i && table_read))
  `JTG_ASSERT_KNOWN(LocKnown, loc_q)

endmodule
