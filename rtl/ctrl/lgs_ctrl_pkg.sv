package lgs_ctrl_pkg;

  import lgs_pkg::*;

  localparam logic [31:0] LgsId = 32'h4c47_5301;

  // register offsets
  localparam logic [AxilAddrW-1:0] RegId = 16'h0000;
  localparam logic [AxilAddrW-1:0] RegBuild = 16'h0004;
  localparam logic [AxilAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [AxilAddrW-1:0] RegEpoch = 16'h000c;
  localparam logic [AxilAddrW-1:0] RegCmdData = 16'h0010;
  localparam logic [AxilAddrW-1:0] RegCmdLevel = 16'h0014;
  localparam logic [AxilAddrW-1:0] RegCmdCtrl = 16'h0018;
  localparam logic [AxilAddrW-1:0] RegRspStatus = 16'h0020;
  localparam logic [AxilAddrW-1:0] RegRspData0 = 16'h0024;
  localparam logic [AxilAddrW-1:0] RegRspData1 = 16'h0028;
  localparam logic [AxilAddrW-1:0] RegRspData2 = 16'h002c;
  localparam logic [AxilAddrW-1:0] RegRspData3 = 16'h0030;
  localparam logic [AxilAddrW-1:0] RegRspPop = 16'h0034;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 16'h0040;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 16'h0044;
  localparam logic [AxilAddrW-1:0] RegScrubInterval = 16'h0048;
  localparam logic [AxilAddrW-1:0] RegScrubIndex = 16'h004c;
  localparam logic [AxilAddrW-1:0] RegInflight = 16'h0050;
  localparam logic [AxilAddrW-1:0] RegRxDropBase = 16'h0100;
  localparam logic [AxilAddrW-1:0] RegPerrBase = 16'h0180;
  localparam logic [AxilAddrW-1:0] RegTxDropBase = 16'h01a0;
  localparam logic [AxilAddrW-1:0] RegEccSbe = 16'h01c0;
  localparam logic [AxilAddrW-1:0] RegEccDbe = 16'h01c4;
  localparam logic [AxilAddrW-1:0] RegEccDbeLoc = 16'h01c8;

  // axi responses
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } lgs_axi_resp_e;

  // status register bits
  localparam int unsigned StatusReady = 0;
  localparam int unsigned StatusCmdOvf = 1;
  localparam int unsigned StatusCommitActive = 2;
  localparam int unsigned StatusEngineBusy = 3;

  // interrupt bits
  localparam int unsigned IrqEccDbe = 0;
  localparam int unsigned IrqCmdOvf = 1;
  localparam int unsigned IrqW = 2;

  // fifo and buffer sizes
  localparam int unsigned CmdDepth = 16;
  localparam int unsigned RspDepth = 16;
  localparam int unsigned DescWords = DescW / AxilDataW;
  localparam int unsigned ArgCountW = 5;
  localparam int unsigned ArgW = CfgDataW;

  // stage resources addressed by control slots
  localparam int unsigned NumCounters = 1024;
  localparam int unsigned NumMeters = 512;
  localparam int unsigned NumArrays = 2;
  localparam int unsigned ScrubIndexW = 14;
  localparam int unsigned MovesW = 4;

  // commit
  localparam int unsigned InflightW = 10;
  localparam int unsigned ScrubIntervalW = 32;

  localparam int unsigned NumCfgTargets = 10;

  // descriptor, word 0 in the low bits
  typedef struct packed {
    logic [AxilDataW-1:0] imm_hi;
    logic [AxilDataW-1:0] imm_lo;
    logic [2:0]           rsvd1_hi;
    logic [4:0]           target;
    logic [2:0]           rsvd1_lo;
    logic                 clear;
    logic [3:0]           array;
    logic [15:0]          index;
    logic [6:0]           rsvd0;
    logic [ArgCountW-1:0] count;
    logic [StageW-1:0]    stage;
    logic [7:0]           tag;
    logic [7:0]           opcode;
  } lgs_desc_t;

  localparam int unsigned DescHdrW = AxilDataW;

  // response fifo entry
  typedef struct packed {
    logic [CtrlResultW-1:0] data;
    logic [7:0]             tag;
    logic [7:0]             opcode;
    logic [MovesW-1:0]      moves;
    lgs_status_e            status;
  } lgs_rsp_entry_t;

  localparam int unsigned RspEntryW = $bits(lgs_rsp_entry_t);
  localparam int unsigned RspValidBit = 31;

  // exact key layout in the argument buffer
  localparam int unsigned KeyHiW = ExactKeyW - ArgW;

  // control slot operand widths
  localparam int unsigned TcamOperandW = 169;
  localparam int unsigned MeterOperandW = 129;

  function automatic logic opcode_known(logic [7:0] opcode);
    case (opcode)
      OpArg, OpCfgWrite, OpCommit, OpExactInsert, OpExactDelete, OpTcamWrite, OpRegRead,
      OpRegWrite, OpCounterRead, OpMeterCfg, OpExactSeed, OpMeterRead:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic cfg_target_staged(logic [4:0] target);
    return target >= CfgXbarSelect;
  endfunction

  function automatic int unsigned cfg_target_chunks(logic [4:0] target);
    case (target)
      CfgParseEntry: return 3;
      CfgHashCfg: return 2;
      CfgActionWord: return 24;
      CfgSaluProgram: return 3;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned cfg_target_entries(logic [4:0] target);
    case (target)
      CfgParseEntry: return ParseTcamEntries;
      CfgParsePolicy: return 256;
      CfgDeparseHdrId: return 16;
      CfgXbarSelect: return 8;
      CfgActionWord: return 256;
      CfgSaluProgram: return 8;
      default: return 1;
    endcase
  endfunction

  // descriptor bits an opcode may set, all others are reserved
  function automatic lgs_desc_t desc_used_mask(logic [7:0] opcode, logic [4:0] target);
    lgs_desc_t m;
    m = '0;
    m.opcode = '1;
    m.tag = '1;
    m.count = '1;
    case (opcode)
      OpArg: begin
        m.imm_hi = '1;
        m.imm_lo = '1;
        m.rsvd1_hi = '1;
        m.target = '1;
        m.rsvd1_lo = '1;
        m.clear = '1;
        m.array = '1;
        m.index = '1;
      end
      OpCfgWrite: begin
        m.stage  = {StageW{cfg_target_staged(target)}};
        m.target = '1;
        m.index  = '1;
      end
      OpExactInsert: begin
        m.stage = '1;
        m.imm_lo[ActionIdxW-1:0] = '1;
        m.imm_hi = '1;
      end
      OpExactDelete: m.stage = '1;
      OpExactSeed: begin
        m.stage  = '1;
        m.imm_lo = '1;
        m.imm_hi = '1;
      end
      OpRegRead: begin
        m.stage = '1;
        m.array = '1;
        m.index = '1;
      end
      OpRegWrite: begin
        m.stage  = '1;
        m.array  = '1;
        m.index  = '1;
        m.imm_lo = '1;
        m.imm_hi = '1;
      end
      OpCounterRead: begin
        m.stage = '1;
        m.index = '1;
        m.clear = '1;
      end
      OpTcamWrite, OpMeterCfg, OpMeterRead: begin
        m.stage = '1;
        m.index = '1;
      end
      default: ;
    endcase
    return m;
  endfunction

endpackage
