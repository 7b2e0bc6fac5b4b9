`include "lgs_assert.svh"

module lgs_action_alu_cover
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       valid_i,
    input lgs_alu_slot_t [NumOps-1:0] ops_i
);

  function automatic logic uses(lgs_alu_slot_t [NumOps-1:0] ops, lgs_alu_op_e opcode);
    for (int i = 0; i < NumOps; i++) begin
      if (ops[i].opcode == opcode) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic reads(lgs_alu_slot_t [NumOps-1:0] ops, lgs_alu_op_e opcode,
                                 lgs_src_kind_e kind);
    for (int i = 0; i < NumOps; i++) begin
      if (ops[i].opcode == opcode && ops[i].src_kind == kind) return 1'b1;
    end
    return 1'b0;
  endfunction

  // each operation in a packet's action
  `LGS_COVER(AluSet_C, valid_i && uses(ops_i, AluSet), clk_i, !rst_ni)
  `LGS_COVER(AluAdd_C, valid_i && uses(ops_i, AluAdd), clk_i, !rst_ni)
  `LGS_COVER(AluSub_C, valid_i && uses(ops_i, AluSub), clk_i, !rst_ni)
  `LGS_COVER(AluAnd_C, valid_i && uses(ops_i, AluAnd), clk_i, !rst_ni)
  `LGS_COVER(AluOr_C, valid_i && uses(ops_i, AluOr), clk_i, !rst_ni)
  `LGS_COVER(AluXor_C, valid_i && uses(ops_i, AluXor), clk_i, !rst_ni)
  `LGS_COVER(AluNot_C, valid_i && uses(ops_i, AluNot), clk_i, !rst_ni)
  `LGS_COVER(AluShl_C, valid_i && uses(ops_i, AluShl), clk_i, !rst_ni)
  `LGS_COVER(AluShr_C, valid_i && uses(ops_i, AluShr), clk_i, !rst_ni)
  `LGS_COVER(AluMin_C, valid_i && uses(ops_i, AluMin), clk_i, !rst_ni)
  `LGS_COVER(AluMax_C, valid_i && uses(ops_i, AluMax), clk_i, !rst_ni)

  // copy and hash-to-field
  `LGS_COVER(AluCopy_C, valid_i && reads(ops_i, AluSet, SrcContainer), clk_i, !rst_ni)
  `LGS_COVER(AluHash0_C, valid_i && reads(ops_i, AluSet, SrcHash0), clk_i, !rst_ni)
  `LGS_COVER(AluHash1_C, valid_i && reads(ops_i, AluSet, SrcHash1), clk_i, !rst_ni)

endmodule

bind lgs_action_alu lgs_action_alu_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .ops_i  (ops_i)
);
