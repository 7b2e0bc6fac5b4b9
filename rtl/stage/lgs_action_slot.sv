`include "lgs_assert.svh"

module lgs_action_slot
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
  import lgs_action_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    // the reserved bits of the slot are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_alu_slot_t                   op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lgs_phv_t                        phv_i,
    input  logic          [ActionDataW-1:0] action_data_i,
    input  logic          [           31:0] hash0_i,
    input  logic          [           31:0] hash1_i,
    output logic                            write_o,
    output lgs_cnt_id_t                     dst_o,
    output logic          [           31:0] value_o
);

  typedef struct packed {
    lgs_alu_op_e    opcode;
    lgs_cnt_id_t    dst;
    logic [4:0]     lsb;
    logic [4:0]     width_m1;
    logic           immediate;
    logic [4:0]     shift;
    lgs_cnt_class_e src_cls;
    logic [7:0]     dst_b;
    logic [15:0]    dst_h;
    logic [31:0]    dst_w;
    logic [7:0]     src_b;
    logic [15:0]    src_h;
    logic [31:0]    src_w;
  } read_t;

  typedef struct packed {
    lgs_alu_op_e opcode;
    lgs_cnt_id_t dst;
    logic [4:0]  lsb;
    logic [31:0] mask;
    logic [31:0] a;
    logic [31:0] b;
    logic [5:0]  amount;
    logic        subtract;
    logic [31:0] dst_value;
  } operand_t;

  typedef struct packed {
    lgs_cnt_id_t dst;
    logic [4:0]  lsb;
    logic [31:0] mask;
    logic [31:0] result;
    logic [31:0] dst_value;
  } result_t;

  function automatic logic is_alu_op(lgs_alu_op_e opcode);
    return opcode inside {AluSet, AluAdd, AluSub, AluAnd, AluOr, AluXor, AluNot, AluShl, AluShr,
                          AluMin, AluMax};
  endfunction

  // container reads within each class
  lgs_cnt_id_t        src_id;
  logic        [ 7:0] dst_b;
  logic        [15:0] dst_h;
  logic        [31:0] dst_w;
  logic        [ 7:0] src_b;
  logic        [15:0] src_h;
  logic        [31:0] src_w;
  logic               from_container;
  logic        [31:0] other_value;
  read_t              read_d;
  read_t              read_q;
  logic               read_valid_q;

  assign src_id         = lgs_cnt_id_t'(op_i.src[7:0]);
  assign from_container = op_i.src_kind == SrcContainer;

  lgs_action_pick u_pick_dst (
      .phv_i(phv_i),
      .idx_i(op_i.dst.idx),
      .b_o  (dst_b),
      .h_o  (dst_h),
      .w_o  (dst_w)
  );

  lgs_action_pick u_pick_src (
      .phv_i(phv_i),
      .idx_i(src_id.idx),
      .b_o  (src_b),
      .h_o  (src_h),
      .w_o  (src_w)
  );

  always_comb begin
    unique case (op_i.src_kind)
      SrcActionData: other_value = action_data_i;
      SrcImmediate:  other_value = op_i.src;
      SrcHash0:      other_value = hash0_i;
      SrcHash1:      other_value = hash1_i;
      default:       other_value = '0;
    endcase
  end

  // a source that is not a container travels as a W value
  always_comb begin
    read_d.opcode    = op_i.opcode;
    read_d.dst       = op_i.dst;
    read_d.lsb       = op_i.lsb;
    read_d.width_m1  = op_i.width_m1;
    read_d.immediate = op_i.src_kind == SrcImmediate;
    read_d.shift     = op_i.src[SrcShiftLsb+:5];
    read_d.src_cls   = from_container ? src_id.cls : CntW;
    read_d.dst_b     = dst_b;
    read_d.dst_h     = dst_h;
    read_d.dst_w     = dst_w;
    read_d.src_b     = src_b;
    read_d.src_h     = src_h;
    read_d.src_w     = from_container ? src_w : other_value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_q <= read_d;
  end

  // class select and field extraction
  logic     [31:0] dst_value;
  logic     [31:0] src_value;
  logic     [31:0] full_b;
  logic     [31:0] mask;
  logic            operand_write_d;
  logic            operand_write_q;
  operand_t        operand_d;
  operand_t        operand_q;

  assign dst_value = lgs_class_value(read_q.dst.cls, read_q.dst_b, read_q.dst_h, read_q.dst_w);
  assign src_value = lgs_class_value(read_q.src_cls, read_q.src_b, read_q.src_h, read_q.src_w);
  assign full_b    = read_q.immediate ? src_value : src_value >> read_q.shift;
  assign mask      = 32'hffff_ffff >> (5'd31 - read_q.width_m1);

  always_comb begin
    operand_write_d = read_valid_q && is_alu_op(read_q.opcode) &&
        read_q.dst.cls != lgs_cnt_class_e'(2'd3);
    operand_d.opcode = read_q.opcode;
    operand_d.dst = read_q.dst;
    operand_d.lsb = read_q.lsb;
    operand_d.mask = mask;
    operand_d.a = (dst_value >> read_q.lsb) & mask;
    operand_d.b = full_b & mask;
    operand_d.amount = full_b[5:0];
    operand_d.subtract = read_q.opcode != AluAdd;
    operand_d.dst_value = dst_value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_write_q <= 1'b0;
    end else begin
      operand_write_q <= operand_write_d;
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q <= operand_d;
  end

  // compute
  logic    [31:0] a;
  logic    [31:0] b;
  logic    [31:0] sum;
  logic           carry;
  logic    [31:0] value;
  logic           result_write_q;
  result_t        result_d;
  result_t        result_q;

  assign a = operand_q.a;
  assign b = operand_q.b;

  // one adder serves add, subtract, min and max; min and max compare by the
  // carry of a - b, which is clear when a is below b
  assign {carry, sum} = {1'b0, a} + {1'b0, b ^ {32{operand_q.subtract}}} + 33'(operand_q.subtract);

  always_comb begin
    unique case (operand_q.opcode)
      AluSet:  value = b;
      AluAdd:  value = sum;
      AluSub:  value = sum;
      AluAnd:  value = a & b;
      AluOr:   value = a | b;
      AluXor:  value = a ^ b;
      AluNot:  value = ~b;
      AluShl:  value = operand_q.amount[5] ? '0 : a << operand_q.amount[4:0];
      AluShr:  value = operand_q.amount[5] ? '0 : a >> operand_q.amount[4:0];
      AluMin:  value = carry ? b : a;
      AluMax:  value = carry ? a : b;
      default: value = '0;
    endcase
    result_d.dst       = operand_q.dst;
    result_d.lsb       = operand_q.lsb;
    result_d.mask      = operand_q.mask;
    result_d.result    = value & operand_q.mask;
    result_d.dst_value = operand_q.dst_value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_write_q <= 1'b0;
    end else begin
      result_write_q <= operand_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // field insert into the input value of the destination
  logic [31:0] field_mask;
  logic [31:0] insert_value;

  assign field_mask   = result_q.mask << result_q.lsb;
  assign insert_value = (result_q.dst_value & ~field_mask) | (result_q.result << result_q.lsb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o <= 1'b0;
    end else begin
      write_o <= result_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    dst_o   <= result_q.dst;
    value_o <= insert_value;
  end

  `LGS_ASSERT_KNOWN(ValidKnown_A, read_valid_q, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(WriteKnown_A, write_o, clk_i, !rst_ni)
  `LGS_ASSERT(WriteNamesContainer_A, write_o |-> dst_o.cls != lgs_cnt_class_e'(2'd3), clk_i,
              !rst_ni)

endmodule
