`include "lgs_assert.svh"

module lgs_action_alu
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  lgs_alu_slot_t [     NumOps-1:0] ops_i,
    input  lgs_phv_t                        phv_i,
    input  logic          [ActionDataW-1:0] action_data_i,
    input  logic          [           31:0] hash0_i,
    input  logic          [           31:0] hash1_i,
    output lgs_phv_t                        phv_o
);

  typedef struct packed {
    lgs_alu_op_e   opcode;
    lgs_cnt_id_t   dst;
    logic [4:0]    lsb;
    logic [4:0]    width_m1;
    lgs_src_kind_e src_kind;
    logic [4:0]    shift;
    logic [31:0]   dst_value;
    logic [31:0]   src_value;
  } fetch_t;

  typedef struct packed {
    lgs_alu_op_e opcode;
    logic        write;
    lgs_cnt_id_t dst;
    logic [4:0]  lsb;
    logic [31:0] field_mask;
    logic [31:0] a;
    logic [31:0] b;
    logic [5:0]  amount;
  } operand_t;

  typedef struct packed {
    logic        write;
    lgs_cnt_id_t dst;
    logic [4:0]  lsb;
    logic [31:0] field_mask;
    logic [31:0] value;
  } result_t;

  function automatic logic is_alu_op(lgs_alu_op_e opcode);
    return opcode inside {AluSet, AluAdd, AluSub, AluAnd, AluOr, AluXor, AluNot, AluShl, AluShr,
                          AluMin, AluMax};
  endfunction

  // pairwise merge tree, the higher slot wins
  function automatic logic [31:0] merge_ops(logic [31:0] base, logic [NumOps-1:0][31:0] value,
                                            logic [NumOps-1:0][31:0] mask);
    for (int unsigned span = 1; span < NumOps; span = span * 2) begin
      for (int unsigned k = 0; k + span < NumOps; k = k + 2 * span) begin
        value[k] = (value[k+span] & mask[k+span]) | (value[k] & ~mask[k+span]);
        mask[k]  = mask[k] | mask[k+span];
      end
    end
    return (value[0] & mask[0]) | (base & ~mask[0]);
  endfunction

  // fetch
  fetch_t [NumOps-1:0] fetch_d;
  fetch_t [NumOps-1:0] fetch_q;
  logic valid10_q;
  lgs_phv_t phv10_q;

  always_comb begin
    for (int unsigned k = 0; k < NumOps; k++) begin
      fetch_d[k].opcode    = ops_i[k].opcode;
      fetch_d[k].dst       = ops_i[k].dst;
      fetch_d[k].lsb       = ops_i[k].lsb;
      fetch_d[k].width_m1  = ops_i[k].width_m1;
      fetch_d[k].src_kind  = ops_i[k].src_kind;
      fetch_d[k].shift     = ops_i[k].src[SrcShiftLsb+:5];
      fetch_d[k].dst_value = lgs_cnt_read(phv_i, ops_i[k].dst);
      unique case (ops_i[k].src_kind)
        SrcContainer:  fetch_d[k].src_value = lgs_cnt_read(phv_i, lgs_cnt_id_t'(ops_i[k].src[7:0]));
        SrcActionData: fetch_d[k].src_value = action_data_i;
        SrcImmediate:  fetch_d[k].src_value = ops_i[k].src;
        SrcHash0:      fetch_d[k].src_value = hash0_i;
        SrcHash1:      fetch_d[k].src_value = hash1_i;
        default:       fetch_d[k].src_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid10_q <= 1'b0;
    end else begin
      valid10_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_q <= fetch_d;
    phv10_q <= phv_i;
  end

  // field extraction
  operand_t [NumOps-1:0] operand_d;
  operand_t [NumOps-1:0] operand_q;
  lgs_phv_t phv11_q;

  always_comb begin
    for (int unsigned k = 0; k < NumOps; k++) begin
      logic [31:0] mask;
      logic [31:0] full_b;
      mask = 32'hffff_ffff >> (5'd31 - fetch_q[k].width_m1);
      full_b = (fetch_q[k].src_kind == SrcImmediate) ? fetch_q[k].src_value
                                                     : fetch_q[k].src_value >> fetch_q[k].shift;
      operand_d[k].opcode = fetch_q[k].opcode;
      operand_d[k].write = valid10_q && is_alu_op(fetch_q[k].opcode) &&
          fetch_q[k].dst.cls != lgs_cnt_class_e'(2'd3);
      operand_d[k].dst = fetch_q[k].dst;
      operand_d[k].lsb = fetch_q[k].lsb;
      operand_d[k].field_mask = mask;
      operand_d[k].a = (fetch_q[k].dst_value >> fetch_q[k].lsb) & mask;
      operand_d[k].b = full_b & mask;
      operand_d[k].amount = full_b[5:0];
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q <= operand_d;
    phv11_q   <= phv10_q;
  end

  // compute
  result_t [NumOps-1:0] result_d;
  result_t [NumOps-1:0] result_q;
  lgs_phv_t phv12_q;

  always_comb begin
    for (int unsigned k = 0; k < NumOps; k++) begin
      logic [31:0] a;
      logic [31:0] b;
      logic [31:0] value;
      a = operand_q[k].a;
      b = operand_q[k].b;
      unique case (operand_q[k].opcode)
        AluSet:  value = b;
        AluAdd:  value = a + b;
        AluSub:  value = a - b;
        AluAnd:  value = a & b;
        AluOr:   value = a | b;
        AluXor:  value = a ^ b;
        AluNot:  value = ~b;
        AluShl:  value = operand_q[k].amount[5] ? '0 : a << operand_q[k].amount[4:0];
        AluShr:  value = operand_q[k].amount[5] ? '0 : a >> operand_q[k].amount[4:0];
        AluMin:  value = (a < b) ? a : b;
        AluMax:  value = (a > b) ? a : b;
        default: value = '0;
      endcase
      result_d[k].write      = operand_q[k].write;
      result_d[k].dst        = operand_q[k].dst;
      result_d[k].lsb        = operand_q[k].lsb;
      result_d[k].field_mask = operand_q[k].field_mask;
      result_d[k].value      = value & operand_q[k].field_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
    phv12_q  <= phv11_q;
  end

  // place and merge into the containers
  logic [NumOps-1:0][31:0] placed_value;
  logic [NumOps-1:0][31:0] placed_mask;
  lgs_phv_t phv_d;

  for (genvar k = 0; k < NumOps; k++) begin : g_place
    assign placed_value[k] = result_q[k].value << result_q[k].lsb;
    assign placed_mask[k]  = result_q[k].write ? result_q[k].field_mask << result_q[k].lsb : '0;
  end

  for (genvar i = 0; i < NumB; i++) begin : g_merge_b
    logic [NumOps-1:0][31:0] mask;
    for (genvar k = 0; k < NumOps; k++) begin : g_hit
      assign mask[k] = (result_q[k].dst == {CntB, 6'(i)}) ? placed_mask[k] : '0;
    end
    assign phv_d.b[i] = 8'(merge_ops({24'b0, phv12_q.b[i]}, placed_value, mask));
  end

  for (genvar i = 0; i < NumH; i++) begin : g_merge_h
    logic [NumOps-1:0][31:0] mask;
    for (genvar k = 0; k < NumOps; k++) begin : g_hit
      assign mask[k] = (result_q[k].dst == {CntH, 6'(i)}) ? placed_mask[k] : '0;
    end
    assign phv_d.h[i] = 16'(merge_ops({16'b0, phv12_q.h[i]}, placed_value, mask));
  end

  for (genvar i = 0; i < NumW; i++) begin : g_merge_w
    logic [NumOps-1:0][31:0] mask;
    for (genvar k = 0; k < NumOps; k++) begin : g_hit
      assign mask[k] = (result_q[k].dst == {CntW, 6'(i)}) ? placed_mask[k] : '0;
    end
    assign phv_d.w[i] = merge_ops(phv12_q.w[i], placed_value, mask);
  end

  always_ff @(posedge clk_i) begin
    phv_o <= phv_d;
  end

  `LGS_ASSERT_KNOWN(ValidKnown_A, valid10_q, clk_i, !rst_ni)

endmodule
