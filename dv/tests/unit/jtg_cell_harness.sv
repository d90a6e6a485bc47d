module jtg_cell_harness
  import jtg_pkg::*;
  import jtg_cell_pkg::*;
(
    input  logic          [HdrCheckedBytes*8-1:0] header_i,
    output header_check_t                         header_check_o,
    input  tag_t                                  tag_i,
    input  seq_t                                  seq_i,
    output prbs_state_t                           seed_o,
    input  prbs_state_t                           state_i,
    output beat_t                                 prbs_beat_o,
    output prbs_state_t                           prbs_advance_o,
    input  crc32_t                                crc_i,
    input  beat_t                                 data_i,
    input  logic          [                  4:0] nbytes_i,
    output crc32_t                                crc_beat_o,
    output crc32_t                                crc_contribution_o,
    output crc32_t                                crc_shift_beat_o,
    output crc32_t        [                  7:0] crc_bytes_fixed_o,
    output crc32_t                                crc_bytes_o,
    output crc32_t                                crc_shift_bytes_o,
    output crc32_t                                crc_final_o,
    output crc32_t                                crc_init_o
);

  assign header_check_o = header_check(header_i);
  assign seed_o = prbs_seed(tag_i, seq_i);
  assign prbs_beat_o = prbs_beat(state_i);
  assign prbs_advance_o = prbs_advance(state_i);

  // full beat and split forms
  assign crc_beat_o = crc32_beat(crc_i, data_i);
  assign crc_contribution_o = crc_contribution(data_i);
  assign crc_shift_beat_o = crc_shift_beat(crc_i);

  // constant partial forms, entry N/4
  assign crc_bytes_fixed_o[0] = crc32_bytes_0(crc_i, data_i);
  assign crc_bytes_fixed_o[1] = crc32_bytes_4(crc_i, data_i);
  assign crc_bytes_fixed_o[2] = crc32_bytes_8(crc_i, data_i);
  assign crc_bytes_fixed_o[3] = crc32_bytes_12(crc_i, data_i);
  assign crc_bytes_fixed_o[4] = crc32_bytes_16(crc_i, data_i);
  assign crc_bytes_fixed_o[5] = crc32_bytes_20(crc_i, data_i);
  assign crc_bytes_fixed_o[6] = crc32_bytes_24(crc_i, data_i);
  assign crc_bytes_fixed_o[7] = crc32_bytes_28(crc_i, data_i);

  // selected partial forms
  assign crc_bytes_o = crc32_bytes(crc_i, data_i, nbytes_i);
  assign crc_shift_bytes_o = crc_shift_bytes(crc_i, nbytes_i);

  assign crc_final_o = crc32_final(crc_i);
  assign crc_init_o = Crc32Init;

endmodule
