`include "lgs_assert.svh"

module lgs_ctrl_cmd_cover
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           rsp_push_i,
    input lgs_rsp_entry_t rsp_entry_i
);

  // responses by command
  `LGS_COVER(CmdArg_C, rsp_push_i && rsp_entry_i.opcode == OpArg, clk_i, !rst_ni)
  `LGS_COVER(CmdCfgWrite_C, rsp_push_i && rsp_entry_i.opcode == OpCfgWrite, clk_i, !rst_ni)
  `LGS_COVER(CmdCommit_C, rsp_push_i && rsp_entry_i.opcode == OpCommit, clk_i, !rst_ni)
  `LGS_COVER(CmdExactInsert_C, rsp_push_i && rsp_entry_i.opcode == OpExactInsert, clk_i, !rst_ni)
  `LGS_COVER(CmdExactDelete_C, rsp_push_i && rsp_entry_i.opcode == OpExactDelete, clk_i, !rst_ni)
  `LGS_COVER(CmdTcamWrite_C, rsp_push_i && rsp_entry_i.opcode == OpTcamWrite, clk_i, !rst_ni)
  `LGS_COVER(CmdRegRead_C, rsp_push_i && rsp_entry_i.opcode == OpRegRead, clk_i, !rst_ni)
  `LGS_COVER(CmdRegWrite_C, rsp_push_i && rsp_entry_i.opcode == OpRegWrite, clk_i, !rst_ni)
  `LGS_COVER(CmdCounterRead_C, rsp_push_i && rsp_entry_i.opcode == OpCounterRead, clk_i, !rst_ni)
  `LGS_COVER(CmdMeterCfg_C, rsp_push_i && rsp_entry_i.opcode == OpMeterCfg, clk_i, !rst_ni)
  `LGS_COVER(CmdExactSeed_C, rsp_push_i && rsp_entry_i.opcode == OpExactSeed, clk_i, !rst_ni)
  `LGS_COVER(CmdMeterRead_C, rsp_push_i && rsp_entry_i.opcode == OpMeterRead, clk_i, !rst_ni)

  // responses by status
  `LGS_COVER(StatusOk_C, rsp_push_i && rsp_entry_i.status == StOk, clk_i, !rst_ni)
  `LGS_COVER(StatusDup_C, rsp_push_i && rsp_entry_i.status == StDup, clk_i, !rst_ni)
  `LGS_COVER(StatusFull_C, rsp_push_i && rsp_entry_i.status == StFull, clk_i, !rst_ni)
  `LGS_COVER(StatusMissing_C, rsp_push_i && rsp_entry_i.status == StMissing, clk_i, !rst_ni)
  `LGS_COVER(StatusBadIndex_C, rsp_push_i && rsp_entry_i.status == StBadIndex, clk_i, !rst_ni)
  `LGS_COVER(StatusBadStage_C, rsp_push_i && rsp_entry_i.status == StBadStage, clk_i, !rst_ni)
  `LGS_COVER(StatusBadOpcode_C, rsp_push_i && rsp_entry_i.status == StBadOpcode, clk_i, !rst_ni)
  `LGS_COVER(StatusReserved_C, rsp_push_i && rsp_entry_i.status == StReserved, clk_i, !rst_ni)
  `LGS_COVER(StatusBusy_C, rsp_push_i && rsp_entry_i.status == StBusy, clk_i, !rst_ni)
  `LGS_COVER(StatusArgError_C, rsp_push_i && rsp_entry_i.status == StArgError, clk_i, !rst_ni)
  `LGS_COVER(StatusEccError_C, rsp_push_i && rsp_entry_i.status == StEccError, clk_i, !rst_ni)
  `LGS_COVER(StatusLocked_C, rsp_push_i && rsp_entry_i.status == StLocked, clk_i, !rst_ni)
  `LGS_COVER(StatusBadArray_C, rsp_push_i && rsp_entry_i.status == StBadArray, clk_i, !rst_ni)

endmodule

bind lgs_ctrl_cmd lgs_ctrl_cmd_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rsp_push_i (rsp_push_o),
    .rsp_entry_i(rsp_entry_o)
);
