`include "jtg_assert.svh"

module jtg_control_axil
  import jtg_pkg::*;
  import jtg_regs_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  reg_addr_t            s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  reg_data_t            s_axil_wdata_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic           [1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  reg_addr_t            s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output reg_data_t            s_axil_rdata_o,
    output logic           [1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic                 write_o,
    output reg_word_addr_t       write_addr_o,
    output reg_data_t            write_data_o,
    input  logic                 write_error_i,
    output logic                 read_o,
    output reg_word_addr_t       read_addr_o,
    input  reg_data_t            read_data_i,
    input  logic                 read_error_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // byte lanes within a word are ignored
  logic unused_byte_address;

  assign unused_byte_address = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // write channel
  logic aw_accept;
  logic w_accept;
  logic aw_full_q;
  logic aw_full_d;
  logic w_full_q;
  logic w_full_d;
  logic awready_q;
  logic wready_q;
  logic bvalid_q;
  logic bvalid_d;
  logic [1:0] bresp_q;
  reg_word_addr_t write_addr_q;
  reg_data_t write_data_q;

  assign aw_accept    = s_axil_awvalid_i && awready_q;
  assign w_accept     = s_axil_wvalid_i && wready_q;

  // the write is performed in the cycle after both halves are held
  assign write_o      = aw_full_q && w_full_q;
  assign write_addr_o = write_addr_q;
  assign write_data_o = write_data_q;

  assign aw_full_d    = (aw_full_q || aw_accept) && !write_o;
  assign w_full_d     = (w_full_q || w_accept) && !write_o;
  assign bvalid_d     = write_o || (bvalid_q && !s_axil_bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q    <= 1'b0;
      w_full_q     <= 1'b0;
      awready_q    <= 1'b0;
      wready_q     <= 1'b0;
      bvalid_q     <= 1'b0;
      bresp_q      <= RespOkay;
      write_addr_q <= '0;
      write_data_q <= '0;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q  <= w_full_d;
      awready_q <= !aw_full_d && !bvalid_d;
      wready_q  <= !w_full_d && !bvalid_d;
      bvalid_q  <= bvalid_d;
      if (aw_accept) begin
        write_addr_q <= s_axil_awaddr_i[AxilAddrBits-1:2];
      end
      if (w_accept) begin
        write_data_q <= s_axil_wdata_i;
      end
      if (write_o) begin
        bresp_q <= write_error_i ? RespSlvErr : RespOkay;
      end
    end
  end

  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o  = wready_q;
  assign s_axil_bvalid_o  = bvalid_q;
  assign s_axil_bresp_o   = bresp_q;

  // read channel
  logic ar_accept;
  logic read_pending_q;
  logic arready_q;
  logic rvalid_q;
  logic rvalid_d;
  logic [1:0] rresp_q;
  reg_data_t rdata_q;
  reg_word_addr_t read_addr_q;

  assign ar_accept   = s_axil_arvalid_i && arready_q;
  assign read_o      = read_pending_q;
  assign read_addr_o = read_addr_q;
  assign rvalid_d    = read_pending_q || (rvalid_q && !s_axil_rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      arready_q      <= 1'b0;
      rvalid_q       <= 1'b0;
      rresp_q        <= RespOkay;
      rdata_q        <= '0;
      read_addr_q    <= '0;
    end else begin
      read_pending_q <= ar_accept;
      arready_q      <= !ar_accept && !rvalid_d;
      rvalid_q       <= rvalid_d;
      if (ar_accept) begin
        read_addr_q <= s_axil_araddr_i[AxilAddrBits-1:2];
      end
      if (read_pending_q) begin
        rdata_q <= read_data_i;
        rresp_q <= read_error_i ? RespSlvErr : RespOkay;
      end
    end
  end

  assign s_axil_arready_o = arready_q;
  assign s_axil_rvalid_o  = rvalid_q;
  assign s_axil_rdata_o   = rdata_q;
  assign s_axil_rresp_o   = rresp_q;

  // handshakes
  `JTG_ASSERT(AwHeldUntilReady, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i)
  `JTG_ASSERT(WHeldUntilReady, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i)
  `JTG_ASSERT(ArHeldUntilReady, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i)
  `JTG_ASSERT(BHeldUntilReady, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                               (s_axil_bresp_o))
  `JTG_ASSERT(RHeldUntilReady, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                               ({s_axil_rdata_o, s_axil_rresp_o}))
  `JTG_ASSERT(OneWriteOutstanding, write_o |-> !bvalid_q)
  `JTG_ASSERT(OneReadOutstanding, read_pending_q |-> !rvalid_q && !arready_q)
  `JTG_ASSERT(NoReadyDuringWrite, (aw_full_q && w_full_q) || bvalid_q |-> !awready_q && !wready_q)
  `JTG_ASSERT_KNOWN(ValidsKnown, {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i,
                                  s_axil_bready_i, s_axil_rready_i})

endmodule
