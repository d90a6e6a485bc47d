module jtg_prim_harness #(
    localparam int unsigned DataBits = 16,
    localparam int unsigned OddDepth = 5,
    localparam int unsigned EvenDepth = 8,
    localparam int unsigned RamAddrBits = 8,
    localparam int unsigned RamDataBits = 200,
    localparam int unsigned Rams = 4
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // fifos, index 0 of depth 5 and index 1 of depth 8
    input  logic [            1:0]                  fifo_push_i,
    input  logic [   DataBits-1:0]                  fifo_push_data_i,
    input  logic [            1:0]                  fifo_pop_i,
    output logic [            1:0]                  fifo_full_o,
    output logic [            1:0]                  fifo_empty_o,
    output logic [            1:0][   DataBits-1:0] fifo_pop_data_o,
    output logic [            1:0][            3:0] fifo_count_o,
    // rams with shared address and data
    input  logic [       Rams-1:0]                  ram_read_i,
    input  logic [RamAddrBits-1:0]                  ram_read_addr_i,
    input  logic [       Rams-1:0]                  ram_write_i,
    input  logic [RamAddrBits-1:0]                  ram_write_addr_i,
    input  logic [RamDataBits-1:0]                  ram_write_data_i,
    output logic [       Rams-1:0][RamDataBits-1:0] ram_read_data_o
);

  // fifos
  jtg_fifo #(
      .DEPTH(OddDepth),
      .WIDTH(DataBits)
  ) u_fifo_odd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fifo_push_i[0]),
      .push_data_i(fifo_push_data_i),
      .full_o     (fifo_full_o[0]),
      .pop_i      (fifo_pop_i[0]),
      .pop_data_o (fifo_pop_data_o[0]),
      .empty_o    (fifo_empty_o[0]),
      .count_o    (fifo_count_o[0][2:0])
  );

  assign fifo_count_o[0][3] = 1'b0;

  jtg_fifo #(
      .DEPTH(EvenDepth),
      .WIDTH(DataBits)
  ) u_fifo_even (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fifo_push_i[1]),
      .push_data_i(fifo_push_data_i),
      .full_o     (fifo_full_o[1]),
      .pop_i      (fifo_pop_i[1]),
      .pop_data_o (fifo_pop_data_o[1]),
      .empty_o    (fifo_empty_o[1]),
      .count_o    (fifo_count_o[1])
  );

  // 256x72 tiles 128x64, 64x128 tiles 64x64 and 32x200 tiles 32x46 when
  // macros are on, index 3 is always behavioural and allows collisions
  jtg_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(72)
  ) u_ram_deep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (ram_read_i[0]),
      .read_addr_i (ram_read_addr_i),
      .read_data_o (ram_read_data_o[0][71:0]),
      .write_i     (ram_write_i[0]),
      .write_addr_i(ram_write_addr_i),
      .write_data_i(ram_write_data_i[71:0])
  );

  assign ram_read_data_o[0][RamDataBits-1:72] = '0;

  jtg_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_ram_square (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (ram_read_i[1]),
      .read_addr_i (ram_read_addr_i[5:0]),
      .read_data_o (ram_read_data_o[1][127:0]),
      .write_i     (ram_write_i[1]),
      .write_addr_i(ram_write_addr_i[5:0]),
      .write_data_i(ram_write_data_i[127:0])
  );

  assign ram_read_data_o[1][RamDataBits-1:128] = '0;

  jtg_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(RamDataBits)
  ) u_ram_wide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (ram_read_i[2]),
      .read_addr_i (ram_read_addr_i[4:0]),
      .read_data_o (ram_read_data_o[2]),
      .write_i     (ram_write_i[2]),
      .write_addr_i(ram_write_addr_i[4:0]),
      .write_data_i(ram_write_data_i)
  );

  jtg_ram_1r1w #(
      .DEPTH       (16),
      .WIDTH       (8),
      .COLLISION_OK(1'b1)
  ) u_ram_collide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (ram_read_i[3]),
      .read_addr_i (ram_read_addr_i[3:0]),
      .read_data_o (ram_read_data_o[3][7:0]),
      .write_i     (ram_write_i[3]),
      .write_addr_i(ram_write_addr_i[3:0]),
      .write_data_i(ram_write_data_i[7:0])
  );

  assign ram_read_data_o[3][RamDataBits-1:8] = '0;

endmodule
