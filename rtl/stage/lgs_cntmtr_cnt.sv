`include "lgs_assert.svh"

module lgs_cntmtr_cnt
  import lgs_pkg::*;
  import lgs_cntmtr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 sweep_i,
    input logic [CntIndexW-1:0] sweep_index_i,

    input logic                        op_valid_i,
    input lgs_cnt_op_e                 op_i,
    input logic        [CntIndexW-1:0] index_i,
    input logic        [CntBytesW-1:0] bytes_i,
    input logic                        clear_i,

    output logic          res_valid_o,
    output lgs_cnt_pair_t res_pair_o,
    output logic          res_dbe_o,
    output lgs_ecc_evt_t  evt_o
);

  typedef struct packed {
    logic                 valid;
    lgs_cnt_op_e          op;
    logic [CntIndexW-1:0] index;
    logic [CntBytesW-1:0] bytes;
    logic                 clear;
  } op_t;

  // low halves final, high halves still as carry and two candidates
  typedef struct packed {
    logic                 valid;
    logic                 we;
    logic                 dbe;
    logic [CntIndexW-1:0] index;
    lgs_cnt_half_t        lo;
    logic                 carry_pkts;
    logic                 carry_bytes;
    lgs_cnt_half_t        hi_same;
    lgs_cnt_half_t        hi_inc;
  } split_t;

  typedef struct packed {
    logic                 valid;
    logic                 dbe;
    logic [CntIndexW-1:0] index;
    lgs_cnt_pair_t        pair;
  } final_t;

  typedef struct packed {
    lgs_cnt_pair_t pair;
    logic          sbe;
    logic          dbe;
  } old_t;

  function automatic lgs_cnt_half_t resolve_hi(logic carry_pkts, logic carry_bytes,
                                               lgs_cnt_half_t hi_same, lgs_cnt_half_t hi_inc);
    lgs_cnt_half_t hi;
    hi.pkts  = carry_pkts ? hi_inc.pkts : hi_same.pkts;
    hi.bytes = carry_bytes ? hi_inc.bytes : hi_same.bytes;
    return hi;
  endfunction

  op_t                           c0_op;
  op_t                           c1_q;
  op_t                           c2_q;
  logic          [ CntCodeW-1:0] ram_rdata;
  logic          [ CntCodeW-1:0] ram_wdata;
  logic                          ram_we;
  logic          [CntIndexW-1:0] ram_waddr;
  lgs_cnt_pair_t                 ram_wpair;

  // c0: ram read
  assign c0_op = '{
          valid: op_valid_i,
          op: op_i,
          index: index_i,
          bytes: bytes_i,
          clear: clear_i
      };

  lgs_ram_1r1w #(
      .WIDTH(CntCodeW),
      .DEPTH(NumCounters)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (op_valid_i),
      .raddr_i(index_i),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
    end else begin
      c1_q <= c0_op;
      c2_q <= c1_q;
    end
  end

  // c1: decode both code words and forward from c3 and c4
  lgs_cnt_pair_t       ram_pair;
  logic          [1:0] ram_sbe;
  logic          [1:0] ram_dbe;
  split_t              c3_q;
  final_t              c4_q;
  final_t              c5_q;
  old_t                c1_base;
  lgs_cnt_half_t       c3_hi;
  old_t                c2_base_q;
  logic                c2_near_q;

  lgs_secded_dec #(
      .DATA_W(CntHalfDataW)
  ) u_dec_lo (
      .code_i(ram_rdata[0+:CntHalfCodeW]),
      .data_o(ram_pair.lo),
      .sbe_o (ram_sbe[0]),
      .dbe_o (ram_dbe[0])
  );

  lgs_secded_dec #(
      .DATA_W(CntHalfDataW)
  ) u_dec_hi (
      .code_i(ram_rdata[CntHalfCodeW+:CntHalfCodeW]),
      .data_o(ram_pair.hi),
      .sbe_o (ram_sbe[1]),
      .dbe_o (ram_dbe[1])
  );

  assign c3_hi = resolve_hi(c3_q.carry_pkts, c3_q.carry_bytes, c3_q.hi_same, c3_q.hi_inc);

  always_comb begin
    c1_base = '{pair: ram_pair, sbe: |ram_sbe, dbe: |ram_dbe};
    if (c3_q.valid && (c3_q.index == c1_q.index)) begin
      c1_base = '{pair: '{hi: c3_hi, lo: c3_q.lo}, sbe: 1'b0, dbe: c3_q.dbe};
    end else if (c4_q.valid && (c4_q.index == c1_q.index)) begin
      c1_base = '{pair: c4_q.pair, sbe: 1'b0, dbe: c4_q.dbe};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_base_q <= '0;
      c2_near_q <= 1'b0;
    end else begin
      c2_base_q <= c1_base;
      c2_near_q <= c2_q.valid && (c2_q.index == c1_q.index);
    end
  end

  // c2: low halves added, high half increments prepared
  old_t          c2_old;
  split_t        c2_split;
  lgs_cnt_half_t lo_sum;
  logic          lo_carry_pkts;
  logic          lo_carry_bytes;
  logic          c2_clear;

  always_comb begin
    c2_old = c2_base_q;
    if (c2_near_q) begin
      c2_old = '{pair: '{hi: c3_hi, lo: c3_q.lo}, sbe: 1'b0, dbe: c3_q.dbe};
    end
  end

  assign {lo_carry_pkts, lo_sum.pkts} = {1'b0, c2_old.pair.lo.pkts} + 1'b1;
  assign {lo_carry_bytes, lo_sum.bytes} = {1'b0, c2_old.pair.lo.bytes} +
                                          (CntHalfW + 1)'(c2_q.bytes);
  assign c2_clear = (c2_q.op == CntOpRead) && c2_q.clear;

  always_comb begin
    c2_split.valid        = c2_q.valid;
    c2_split.index        = c2_q.index;
    c2_split.dbe          = c2_old.dbe;
    c2_split.we           = c2_old.sbe && !c2_old.dbe;
    c2_split.lo           = c2_old.pair.lo;
    c2_split.carry_pkts   = 1'b0;
    c2_split.carry_bytes  = 1'b0;
    c2_split.hi_same      = c2_old.pair.hi;
    c2_split.hi_inc.pkts  = c2_old.pair.hi.pkts + 1'b1;
    c2_split.hi_inc.bytes = c2_old.pair.hi.bytes + 1'b1;
    if (c2_clear) begin
      c2_split.dbe     = 1'b0;
      c2_split.we      = 1'b1;
      c2_split.lo      = '0;
      c2_split.hi_same = '0;
    end else if ((c2_q.op == CntOpPkt) && !c2_old.dbe) begin
      c2_split.we          = 1'b1;
      c2_split.lo          = lo_sum;
      c2_split.carry_pkts  = lo_carry_pkts;
      c2_split.carry_bytes = lo_carry_bytes;
    end
  end

  // c3: high halves resolved and written
  final_t        c3_final;
  logic          res_valid_q;
  lgs_cnt_pair_t res_pair_q;
  logic          res_dbe_q;
  lgs_ecc_evt_t  evt_q;

  assign c3_final = '{
          valid: c3_q.valid,
          dbe: c3_q.dbe,
          index: c3_q.index,
          pair: '{hi: c3_hi, lo: c3_q.lo}
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_q        <= '0;
      c4_q        <= '0;
      c5_q        <= '0;
      res_valid_q <= 1'b0;
      res_pair_q  <= '0;
      res_dbe_q   <= 1'b0;
      evt_q       <= '0;
    end else begin
      c3_q        <= c2_split;
      c4_q        <= c3_final;
      c5_q        <= c4_q;
      res_valid_q <= c2_q.valid;
      res_pair_q  <= c2_old.dbe ? '0 : c2_old.pair;
      res_dbe_q   <= c2_old.dbe;
      evt_q.valid <= c2_q.valid && (c2_old.sbe || c2_old.dbe);
      evt_q.dbe   <= c2_old.dbe;
      evt_q.unit  <= EccCounter;
      evt_q.index <= 16'(c2_q.index);
    end
  end

  assign ram_we    = sweep_i || (c3_q.valid && c3_q.we);
  assign ram_waddr = sweep_i ? sweep_index_i : c3_q.index;
  assign ram_wpair = sweep_i ? '0 : c3_final.pair;

  lgs_secded_enc #(
      .DATA_W(CntHalfDataW)
  ) u_enc_lo (
      .data_i(ram_wpair.lo),
      .code_o(ram_wdata[0+:CntHalfCodeW])
  );

  lgs_secded_enc #(
      .DATA_W(CntHalfDataW)
  ) u_enc_hi (
      .data_i(ram_wpair.hi),
      .code_o(ram_wdata[CntHalfCodeW+:CntHalfCodeW])
  );

  assign res_valid_o = res_valid_q;
  assign res_pair_o  = res_pair_q;
  assign res_dbe_o   = res_dbe_q;
  assign evt_o       = evt_q;

  // assertions
`ifndef SYNTHESIS
  logic c4_hit;
  logic c5_hit;
  logic c4_same;
  logic c5_same;

  assign c4_hit  = c4_q.valid && (c4_q.index == c2_q.index);
  assign c5_hit  = c5_q.valid && (c5_q.index == c2_q.index);
  assign c4_same = {c2_base_q.pair, c2_base_q.dbe} == {c4_q.pair, c4_q.dbe};
  assign c5_same = {c2_base_q.pair, c2_base_q.dbe} == {c5_q.pair, c5_q.dbe};
`endif

  `LGS_ASSERT_NEVER(OpDuringSweep_A, op_valid_i && sweep_i, clk_i, !rst_ni)
  `LGS_ASSERT(NearForward_A, c2_q.valid |-> c2_near_q == (c3_q.valid && c3_q.index == c2_q.index),
              clk_i, !rst_ni)
  `LGS_ASSERT(FarForward4_A, c2_q.valid && !c2_near_q && c4_hit |-> c4_same, clk_i, !rst_ni)
  `LGS_ASSERT(FarForward5_A, c2_q.valid && !c2_near_q && !c4_hit && c5_hit |-> c5_same, clk_i,
              !rst_ni)
  `LGS_ASSERT_NEVER(PktWriteAfterDbe_A,
                    c2_q.valid && (c2_q.op == CntOpPkt) && c2_old.dbe && c2_split.we, clk_i,
                    !rst_ni)

endmodule
