`include "lgs_assert.svh"

module lgs_salu_alu
  import lgs_pkg::*;
  import lgs_salu_pkg::*;
(
    input  lgs_salu_prog_t                                prog_i,
    input  logic           [          1:0][SaluHalfW-1:0] opnd_i,
    input  lgs_salu_word_t                                old_i,
    output lgs_salu_word_t                                new_o,
    output logic           [SaluHalfW-1:0]                out_o,
    output logic                                          modify_o
);

  localparam int unsigned NumUpdates = 4;

  function automatic logic [SaluHalfW-1:0] operand(lgs_salu_opnd_e sel, lgs_salu_word_t old,
                                                   logic [1:0][SaluHalfW-1:0] opnd,
                                                   logic [SaluHalfW-1:0] cconst);
    case (sel)
      OpndLo:   return old.lo;
      OpndHi:   return old.hi;
      OpndPhv0: return opnd[0];
      OpndPhv1: return opnd[1];
      default:  return cconst;
    endcase
  endfunction

  function automatic logic compare(lgs_salu_func_e func, logic [SaluHalfW-1:0] a,
                                   logic [SaluHalfW-1:0] b);
    logic [SaluHalfW-1:0] a_signed;
    logic [SaluHalfW-1:0] b_signed;
    a_signed = {~a[SaluHalfW-1], a[SaluHalfW-2:0]};
    b_signed = {~b[SaluHalfW-1], b[SaluHalfW-2:0]};
    case (func)
      CmpNever:  return 1'b0;
      CmpAlways: return 1'b1;
      CmpEq:     return a == b;
      CmpNe:     return a != b;
      CmpLtu:    return a < b;
      CmpGeu:    return a >= b;
      CmpLts:    return a_signed < b_signed;
      default:   return a_signed >= b_signed;
    endcase
  endfunction

  function automatic logic [SaluHalfW-1:0] source(
      lgs_salu_src_e sel, logic [1:0][SaluHalfW-1:0] opnd, logic [1:0][SaluHalfW-1:0] k);
    case (sel)
      SrcPhv0: return opnd[0];
      SrcPhv1: return opnd[1];
      SrcK0:   return k[0];
      default: return k[1];
    endcase
  endfunction

  function automatic logic [SaluHalfW-1:0] update(lgs_salu_upd_op_e op, logic [SaluHalfW-1:0] old,
                                                  logic [SaluHalfW-1:0] src);
    case (op)
      UpdKeep: return old;
      UpdSet:  return src;
      UpdAdd:  return old + src;
      UpdSub:  return old - src;
      UpdMin:  return (old < src) ? old : src;
      UpdMax:  return (old < src) ? src : old;
      UpdOr:   return old | src;
      default: return old & src;
    endcase
  endfunction

  logic           [           1:0]                cmp;
  logic           [           1:0]                upd_sel;
  lgs_salu_word_t [NumUpdates-1:0]                cand_word;
  logic           [NumUpdates-1:0][SaluHalfW-1:0] cand_out;
  logic           [NumUpdates-1:0]                cand_modify;

  // comparisons
  for (genvar c = 0; c < 2; c++) begin : g_cmp
    assign cmp[c] = compare(
        prog_i.cmp[c].func,
        operand(
            prog_i.cmp[c].asel, old_i, opnd_i, prog_i.cconst[c]
        ),
        operand(
            prog_i.cmp[c].bsel, old_i, opnd_i, prog_i.cconst[c])
    );
  end

  assign upd_sel = cmp;

  // four candidate updates, all from the same old value
  for (genvar u = 0; u < NumUpdates; u++) begin : g_upd
    lgs_salu_upd_t upd;

    assign upd = prog_i.upd[u];

    assign cand_word[u].lo = update(upd.lo_op, old_i.lo, source(upd.lo_src, opnd_i, prog_i.k));
    assign cand_word[u].hi = update(upd.hi_op, old_i.hi, source(upd.hi_src, opnd_i, prog_i.k));
    assign cand_modify[u] = (upd.lo_op != UpdKeep) || (upd.hi_op != UpdKeep);

    always_comb begin
      case (upd.out)
        OutOldLo: cand_out[u] = old_i.lo;
        OutOldHi: cand_out[u] = old_i.hi;
        OutNewLo: cand_out[u] = cand_word[u].lo;
        OutNewHi: cand_out[u] = cand_word[u].hi;
        OutK0:    cand_out[u] = prog_i.k[0];
        OutK1:    cand_out[u] = prog_i.k[1];
        OutCmp:   cand_out[u] = SaluHalfW'(cmp);
        default:  cand_out[u] = '0;
      endcase
    end
  end

  // 4:1 select by the comparison bits
  assign new_o    = cand_word[upd_sel];
  assign out_o    = cand_out[upd_sel];
  assign modify_o = cand_modify[upd_sel];

endmodule
