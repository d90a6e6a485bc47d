package jtg_regs_pkg;

  import jtg_pkg::*;

  typedef logic [AxilAddrBits-1:0] reg_addr_t;
  typedef logic [AxilDataBits-1:0] reg_data_t;
  typedef logic [AxilAddrBits-1:2] reg_word_addr_t;

  // reset increment, 170,666.67 units of 2^-16 ns per cycle at 384 MHz
  localparam logic [IncBits-1:0] IncReset = 64'h0002_9AAA_AAAA_AAAB;

  // global registers
  localparam reg_addr_t RegId = 16'h0000;
  localparam reg_addr_t RegParams = 16'h0004;
  localparam reg_addr_t RegStatus = 16'h0008;
  localparam reg_addr_t RegControl = 16'h000C;
  localparam reg_addr_t RegStartTimeLo = 16'h0010;
  localparam reg_addr_t RegStartTimeHi = 16'h0014;
  localparam reg_addr_t RegStopTimeLo = 16'h0018;
  localparam reg_addr_t RegStopTimeHi = 16'h001C;
  localparam reg_addr_t RegApplyTimeLo = 16'h0020;
  localparam reg_addr_t RegApplyTimeHi = 16'h0024;
  localparam reg_addr_t RegSnapTimeLo = 16'h0028;
  localparam reg_addr_t RegSnapTimeHi = 16'h002C;
  localparam reg_addr_t RegTimeLo = 16'h0030;
  localparam reg_addr_t RegTimeHi = 16'h0034;
  localparam reg_addr_t RegEpoch = 16'h0038;
  localparam reg_addr_t RegRunCycleLo = 16'h003C;
  localparam reg_addr_t RegRunCycleHi = 16'h0040;
  localparam reg_addr_t RegIncFrac = 16'h0044;
  localparam reg_addr_t RegIncInt = 16'h0048;
  localparam reg_addr_t RegStepLo = 16'h004C;
  localparam reg_addr_t RegStepHi = 16'h0050;
  localparam reg_addr_t RegErr = 16'h0054;
  localparam reg_addr_t RegErrMask = 16'h0058;
  localparam reg_addr_t RegIrqStatus = 16'h005C;
  localparam reg_addr_t RegTableCmd = 16'h0060;
  localparam reg_addr_t RegTableIndex = 16'h0064;
  localparam reg_addr_t RegTableData = 16'h0080;

  // per-port block at PortBlockBase + 0x40 p
  localparam reg_addr_t PortBlockBase = 16'h0100;
  localparam logic [5:0] PortTxCorrLo = 6'h00;
  localparam logic [5:0] PortTxCorrHi = 6'h04;
  localparam logic [5:0] PortRxCorrLo = 6'h08;
  localparam logic [5:0] PortRxCorrHi = 6'h0C;
  localparam logic [5:0] PortHistBaseLo = 6'h10;
  localparam logic [5:0] PortHistBaseHi = 6'h14;
  localparam logic [5:0] PortHistShift = 6'h18;
  localparam logic [5:0] PortDrainTime = 6'h1C;
  localparam logic [5:0] PortResync = 6'h20;

  // channel arrays at base + p * 0x20 + 4 ch
  localparam reg_addr_t CreditInitBase = 16'h0400;
  localparam reg_addr_t CreditCountBase = 16'h0600;
  localparam reg_addr_t StarveTimeoutBase = 16'h0800;

  // STATUS bits
  localparam int unsigned StatusInitDone = 0;
  localparam int unsigned StatusRunning = 1;
  localparam int unsigned StatusFlushing = 2;
  localparam int unsigned StatusStartArmed = 3;
  localparam int unsigned StatusStopArmed = 4;
  localparam int unsigned StatusApplyArmed = 5;
  localparam int unsigned StatusSnapArmed = 6;
  localparam int unsigned StatusSnapBusy = 7;
  localparam int unsigned StatusClearBusy = 8;
  localparam int unsigned StatusTableBusy = 9;
  localparam int unsigned StatusApplyBusy = 10;

  // CONTROL bits
  localparam int unsigned ControlArmStart = 0;
  localparam int unsigned ControlArmStop = 1;
  localparam int unsigned ControlArmApply = 2;
  localparam int unsigned ControlArmSnapshot = 3;
  localparam int unsigned ControlClearStats = 4;
  localparam int unsigned ControlApplyStep = 5;

  // TBL_CMD fields
  localparam int unsigned TableCmdTableLsb = 0;
  localparam int unsigned TableCmdTableBits = 4;
  localparam int unsigned TableCmdWrite = 8;
  localparam int unsigned TableCmdError = 30;
  localparam int unsigned TableCmdBusy = 31;

  // field widths
  localparam int unsigned HistBaseHiBits = LatencyBits - AxilDataBits;
  localparam int unsigned RunCycleHiBits = CycleBits - AxilDataBits;
  localparam int unsigned TableIndexLimit = 2 * NumProfiles;

  // register selector, decoded from an address
  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelParams,
    SelStatus,
    SelControl,
    SelStartTimeLo,
    SelStartTimeHi,
    SelStopTimeLo,
    SelStopTimeHi,
    SelApplyTimeLo,
    SelApplyTimeHi,
    SelSnapTimeLo,
    SelSnapTimeHi,
    SelTimeLo,
    SelTimeHi,
    SelEpoch,
    SelRunCycleLo,
    SelRunCycleHi,
    SelIncFrac,
    SelIncInt,
    SelStepLo,
    SelStepHi,
    SelErr,
    SelErrMask,
    SelIrqStatus,
    SelTableCmd,
    SelTableIndex,
    SelTableData,
    SelTxCorrLo,
    SelTxCorrHi,
    SelRxCorrLo,
    SelRxCorrHi,
    SelHistBaseLo,
    SelHistBaseHi,
    SelHistShift,
    SelDrainTime,
    SelResync,
    SelCreditInit,
    SelCreditCount,
    SelStarveTimeout
  } reg_sel_e;

  typedef struct packed {
    reg_sel_e   sel;
    port_t      port;
    channel_t   channel;
    logic [3:0] word;
  } reg_decode_t;

  // Ports at or above port_limit decode to SelNone, which answers SLVERR.
  function automatic reg_decode_t reg_decode(reg_word_addr_t addr, logic [PortBits:0] port_limit);
    reg_decode_t decoded;
    logic [3:0] block;
    decoded = '{sel: SelNone, port: '0, channel: '0, word: '0};
    block   = addr[11:8];
    if (addr[AxilAddrBits-1:12] == '0) begin
      if (block == 4'h0) begin
        if (addr[7:6] == 2'b10) begin
          decoded.sel  = SelTableData;
          decoded.word = addr[5:2];
        end else begin
          case ({
            addr[7:2], 2'b00
          })
            RegId[7:0]: decoded.sel = SelId;
            RegParams[7:0]: decoded.sel = SelParams;
            RegStatus[7:0]: decoded.sel = SelStatus;
            RegControl[7:0]: decoded.sel = SelControl;
            RegStartTimeLo[7:0]: decoded.sel = SelStartTimeLo;
            RegStartTimeHi[7:0]: decoded.sel = SelStartTimeHi;
            RegStopTimeLo[7:0]: decoded.sel = SelStopTimeLo;
            RegStopTimeHi[7:0]: decoded.sel = SelStopTimeHi;
            RegApplyTimeLo[7:0]: decoded.sel = SelApplyTimeLo;
            RegApplyTimeHi[7:0]: decoded.sel = SelApplyTimeHi;
            RegSnapTimeLo[7:0]: decoded.sel = SelSnapTimeLo;
            RegSnapTimeHi[7:0]: decoded.sel = SelSnapTimeHi;
            RegTimeLo[7:0]: decoded.sel = SelTimeLo;
            RegTimeHi[7:0]: decoded.sel = SelTimeHi;
            RegEpoch[7:0]: decoded.sel = SelEpoch;
            RegRunCycleLo[7:0]: decoded.sel = SelRunCycleLo;
            RegRunCycleHi[7:0]: decoded.sel = SelRunCycleHi;
            RegIncFrac[7:0]: decoded.sel = SelIncFrac;
            RegIncInt[7:0]: decoded.sel = SelIncInt;
            RegStepLo[7:0]: decoded.sel = SelStepLo;
            RegStepHi[7:0]: decoded.sel = SelStepHi;
            RegErr[7:0]: decoded.sel = SelErr;
            RegErrMask[7:0]: decoded.sel = SelErrMask;
            RegIrqStatus[7:0]: decoded.sel = SelIrqStatus;
            RegTableCmd[7:0]: decoded.sel = SelTableCmd;
            RegTableIndex[7:0]: decoded.sel = SelTableIndex;
            default: decoded.sel = SelNone;
          endcase
        end
      end else if (block == 4'h1 || block == 4'h2) begin
        decoded.port = {addr[9], addr[7:6]};
        case ({
          addr[5:2], 2'b00
        })
          PortTxCorrLo: decoded.sel = SelTxCorrLo;
          PortTxCorrHi: decoded.sel = SelTxCorrHi;
          PortRxCorrLo: decoded.sel = SelRxCorrLo;
          PortRxCorrHi: decoded.sel = SelRxCorrHi;
          PortHistBaseLo: decoded.sel = SelHistBaseLo;
          PortHistBaseHi: decoded.sel = SelHistBaseHi;
          PortHistShift: decoded.sel = SelHistShift;
          PortDrainTime: decoded.sel = SelDrainTime;
          PortResync: decoded.sel = SelResync;
          default: decoded.sel = SelNone;
        endcase
      end else begin
        decoded.port    = addr[7:5];
        decoded.channel = addr[4:2];
        case (block)
          CreditInitBase[11:8]: decoded.sel = SelCreditInit;
          CreditCountBase[11:8]: decoded.sel = SelCreditCount;
          StarveTimeoutBase[11:8]: decoded.sel = SelStarveTimeout;
          default: decoded.sel = SelNone;
        endcase
      end
      if ({1'b0, decoded.port} >= port_limit) begin
        decoded.sel = SelNone;
      end
    end
    return decoded;
  endfunction

endpackage
