// The mutant copy of jtg_sched_profile, declared inside this module so that
// it can sit next to the original in one compile. The proof reads the copy's
// text as gate.sv.
module jtg_sched_profile_mutant
  import jtg_pkg::*;
  import jtg_sched_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sweep_i,
    input  logic     [ProfileBits-1:0] sweep_index_i,
    input  logic                       apply_i,
    input  logic                       form_read_i,
    input  logic     [ProfileBits-1:0] form_index_i,
    output profile_t                   form_profile_o,
    output logic     [ GapIntBits-1:0] form_spread_o,
    input  logic                       table_i,
    input  logic                       table_write_i,
    input  logic     [  ProfileBits:0] table_index_i,
    input  profile_t                   table_data_i,
    output logic                       table_done_o,
    output logic                       table_error_o,
    output profile_t                   table_data_o
);

  // The copy's RAMs return the read data of the original's, which
  // jtg_sched_profile_equiv drives into shared_data.
  module jtg_ram_1r1w #(
      parameter int unsigned DEPTH = 64,
      parameter int unsigned WIDTH = 32,
      parameter bit COLLISION_OK = 1'b0,
      localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
  ) (
      input  logic                clk_i,
      input  logic                rst_ni,
      input  logic                read_i,
      input  logic [AddrBits-1:0] read_addr_i,
      output logic [   WIDTH-1:0] read_data_o,
      input  logic                write_i,
      input  logic [AddrBits-1:0] write_addr_i,
      input  logic [   WIDTH-1:0] write_data_i
  );
    logic [WIDTH-1:0] shared_data;

    assign read_data_o = shared_data;
  endmodule

`include "gate.sv"

  jtg_sched_profile u_profile (.*);

endmodule
