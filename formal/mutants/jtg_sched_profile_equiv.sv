// The profile tables against a copy with a mutant, same inputs, reset in the
// first cycle. The formation profile is compared in the cycle after a
// formation read, the only cycle in which jtg_sched_form takes it, and the
// spread copy and the table outputs in every cycle.
module jtg_sched_profile_equiv
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       sweep_i,
    input logic     [ProfileBits-1:0] sweep_index_i,
    input logic                       apply_i,
    input logic                       form_read_i,
    input logic     [ProfileBits-1:0] form_index_i,
    input logic                       table_i,
    input logic                       table_write_i,
    input logic     [  ProfileBits:0] table_index_i,
    input profile_t                   table_data_i
);

  profile_t gold_form_profile;
  profile_t mutant_form_profile;
  logic [GapIntBits-1:0] gold_form_spread;
  logic [GapIntBits-1:0] mutant_form_spread;
  logic gold_table_done;
  logic mutant_table_done;
  logic gold_table_error;
  logic mutant_table_error;
  profile_t gold_table_data;
  profile_t mutant_table_data;
  logic first_step_q = 1'b1;
  logic spread_equal;
  logic read_q = 1'b0;

  always_ff @(posedge clk_i) begin
    first_step_q <= 1'b0;
    read_q       <= form_read_i;
  end

  always_comb if (first_step_q) assume (!rst_ni);

  // the spread flops have no reset, so both copies start from the same content
  always_comb if (first_step_q) assume (spread_equal);

  jtg_sched_profile u_gold (
      .clk_i,
      .rst_ni,
      .sweep_i,
      .sweep_index_i,
      .apply_i,
      .form_read_i,
      .form_index_i,
      .form_profile_o(gold_form_profile),
      .form_spread_o (gold_form_spread),
      .table_i,
      .table_write_i,
      .table_index_i,
      .table_data_i,
      .table_done_o  (gold_table_done),
      .table_error_o (gold_table_error),
      .table_data_o  (gold_table_data)
  );

  jtg_sched_profile_mutant u_mutant (
      .clk_i,
      .rst_ni,
      .sweep_i,
      .sweep_index_i,
      .apply_i,
      .form_read_i,
      .form_index_i,
      .form_profile_o(mutant_form_profile),
      .form_spread_o (mutant_form_spread),
      .table_i,
      .table_write_i,
      .table_index_i,
      .table_data_i,
      .table_done_o  (mutant_table_done),
      .table_error_o (mutant_table_error),
      .table_data_o  (mutant_table_data)
  );

  // The copy's RAMs are replaced by the original's read data. This is exact
  // while both see the same RAM inputs in every cycle, which is asserted
  // below, and it also gives a colliding read the same unknown data on both
  // sides.
  assign u_mutant.u_profile.g_bank[0].u_bank.shared_data = u_gold.bank_data[0];
  assign u_mutant.u_profile.g_bank[1].u_bank.shared_data = u_gold.bank_data[1];

  logic ram_inputs_equal;

  always_comb begin
    ram_inputs_equal = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      ram_inputs_equal &= u_gold.bank_read[bank] == u_mutant.u_profile.bank_read[bank];
      ram_inputs_equal &= u_gold.bank_write[bank] == u_mutant.u_profile.bank_write[bank];
      if (u_gold.bank_read[bank]) begin
        ram_inputs_equal &= u_gold.bank_read_addr[bank] ==
            u_mutant.u_profile.bank_read_addr[bank];
      end
      if (u_gold.bank_write[bank]) begin
        ram_inputs_equal &= u_gold.bank_write_addr[bank] ==
            u_mutant.u_profile.bank_write_addr[bank];
        ram_inputs_equal &= u_gold.bank_write_data[bank] ==
            u_mutant.u_profile.bank_write_data[bank];
      end
    end
  end

  // table state, for the induction
  logic state_equal;

  always_comb begin
    spread_equal = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < NumProfiles; index++) begin
        spread_equal &= u_gold.spread_q[bank][index] == u_mutant.u_profile.spread_q[bank][index];
      end
    end
  end

  assign state_equal = spread_equal && u_gold.loc_q == u_mutant.u_profile.loc_q &&
      u_gold.mirror_q == u_mutant.u_profile.mirror_q &&
      u_gold.pending_q == u_mutant.u_profile.pending_q &&
      (!u_gold.pending_q ||
       (u_gold.pending_write_q == u_mutant.u_profile.pending_write_q &&
        u_gold.pending_index_q == u_mutant.u_profile.pending_index_q &&
        u_gold.pending_data_q == u_mutant.u_profile.pending_data_q));

  always_comb begin
    assert (ram_inputs_equal);
    assert (state_equal);
    assert (gold_form_spread == mutant_form_spread);
    assert (gold_table_done == mutant_table_done && gold_table_error == mutant_table_error &&
            gold_table_data == mutant_table_data);
    if (read_q) begin
      assert (gold_form_profile == mutant_form_profile);
    end
  end

endmodule
