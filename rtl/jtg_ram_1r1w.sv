`include "jtg_assert.svh"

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

  // macro kinds of the register file, with the area of each in 0.01 um2
  localparam int unsigned Macro32x46 = 0;
  localparam int unsigned Macro64x64 = 1;
  localparam int unsigned Macro128x64 = 2;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      Macro32x46: return 32;
      Macro64x64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    return (kind == Macro32x46) ? 46 : 64;
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      Macro32x46: return 1021;
      Macro64x64: return 2341;
      default: return 2809;
    endcase
  endfunction

  function automatic int unsigned tiled_area(int unsigned kind);
    int unsigned banks;
    int unsigned slices;
    banks  = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    slices = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return banks * slices * macro_area(kind);
  endfunction

  // smallest total area, the larger macro on a tie
  function automatic int unsigned pick_macro();
    int unsigned best;
    best = Macro128x64;
    if (tiled_area(Macro64x64) < tiled_area(best)) best = Macro64x64;
    if (tiled_area(Macro32x46) < tiled_area(best)) best = Macro32x46;
    return best;
  endfunction

`ifdef JTG_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacros = (DEPTH * WIDTH > MacroMinBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // With COLLISION_OK set, a read of the row being written returns unknown
  // data, so a user that needs the new word must forward it from the write port.
`ifndef SYNTHESIS
  logic collision;

  assign collision = read_i && write_i && (read_addr_i == write_addr_i);
`else
  // the reset and the collision option only feed assertions
  logic unused_assertion_inputs;

  assign unused_assertion_inputs = rst_ni ^ COLLISION_OK;
`endif

  if (UseMacros) begin : g_macro
    localparam int unsigned Kind = pick_macro();
    localparam int unsigned MacroDepth = macro_depth(Kind);
    localparam int unsigned MacroWidth = macro_width(Kind);
    localparam int unsigned RowBits = $clog2(MacroDepth);
    localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Slices = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned TileWidth = Slices * MacroWidth;

    logic [Banks-1:0][TileWidth-1:0] bank_data;
    logic [TileWidth-1:0] write_data_padded;
    logic [TileWidth-1:0] read_data_padded;
    logic [RowBits-1:0] read_row;
    logic [RowBits-1:0] write_row;
    logic [BankBits-1:0] read_bank;
    logic [BankBits-1:0] write_bank;

    assign write_data_padded = TileWidth'(write_data_i);

    // address split
    if (Banks > 1) begin : g_banked
      assign read_bank  = read_addr_i[AddrBits-1:RowBits];
      assign write_bank = write_addr_i[AddrBits-1:RowBits];
      assign read_row   = read_addr_i[RowBits-1:0];
      assign write_row  = write_addr_i[RowBits-1:0];
    end else begin : g_single
      assign read_bank  = '0;
      assign write_bank = '0;
      assign read_row   = RowBits'(read_addr_i);
      assign write_row  = RowBits'(write_addr_i);
    end

    // tiles
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic read_enable;
      logic write_enable;

      assign read_enable  = read_i && (read_bank == BankBits'(bank));
      assign write_enable = write_i && (write_bank == BankBits'(bank));

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        if (Kind == Macro128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(bank_data[bank][slice*MacroWidth+:MacroWidth]),
              .raddr_in (read_row),
              .ren_in   (read_enable),
              .wdata_in (write_data_padded[slice*MacroWidth+:MacroWidth]),
              .waddr_in (write_row),
              .wen_in   (write_enable),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .wclk     (clk_i)
          );
        end else if (Kind == Macro64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(bank_data[bank][slice*MacroWidth+:MacroWidth]),
              .raddr_in (read_row),
              .ren_in   (read_enable),
              .wdata_in (write_data_padded[slice*MacroWidth+:MacroWidth]),
              .waddr_in (write_row),
              .wen_in   (write_enable),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .wclk     (clk_i)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(bank_data[bank][slice*MacroWidth+:MacroWidth]),
              .raddr_in (read_row),
              .ren_in   (read_enable),
              .wdata_in (write_data_padded[slice*MacroWidth+:MacroWidth]),
              .waddr_in (write_row),
              .wen_in   (write_enable),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .wclk     (clk_i)
          );
        end
      end
    end

    // read mux
    // The macro holds its output between reads, so only the select is kept.
    // One bank is read directly, to avoid an index past the end of bank_data.
    if (Banks > 1) begin : g_read_mux
      logic [BankBits-1:0] read_bank_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_bank_q <= '0;
        end else if (read_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_data_padded = bank_data[read_bank_q];
    end else begin : g_read_single
      assign read_data_padded = bank_data[0];
    end
    assign read_data_o = read_data_padded[WIDTH-1:0];

    if (TileWidth > WIDTH) begin : g_padding
      logic unused_padding;
      assign unused_padding = ^read_data_padded[TileWidth-1:WIDTH];
    end

  end else begin : g_behavioural
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[write_addr_i] <= write_data_i;
      end
    end

    // a colliding read returns unknown data, as the macros do
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_q <= memory_q[read_addr_i];
`ifndef SYNTHESIS
        if (collision) begin
          read_data_q <= 'x;
        end
`endif
      end
    end

    assign read_data_o = read_data_q;
  end

  // port conflicts and addresses
  `JTG_ASSERT(NoCollision, COLLISION_OK || !collision)
  `JTG_ASSERT(ReadAddressInRange, read_i |-> {1'b0, read_addr_i} < (AddrBits + 1)'(DEPTH))
  `JTG_ASSERT(WriteAddressInRange, write_i |-> {1'b0, write_addr_i} < (AddrBits + 1)'(DEPTH))
  `JTG_ASSERT_KNOWN(EnablesKnown, {read_i, write_i})
  `JTG_ASSERT(ReadAddressKnown, read_i |-> !$isunknown(read_addr_i))
  `JTG_ASSERT(WriteAddressKnown, write_i |-> !$isunknown(write_addr_i))

endmodule
