`include "lgs_assert.svh"

module lgs_parse_extract
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // the state of the step reads the policy outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_parse_step_t                         step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [WindowBytes-1:0][7:0] window_i,
    output logic                                    kill_o,
    output logic             [     LocalW-1:0]      kill_ctx_o,
    input  lgs_policy_e                             policy_i,
    output lgs_parse_apply_t                        apply_o
);

  typedef struct packed {
    logic                               valid;
    logic [LocalW-1:0]                  ctx;
    logic                               apply;
    logic                               last;
    lgs_perr_e                          perr;
    logic [8:0]                         payload_off;
    logic [RunLenW-1:0]                 run_bytes;
    logic [DstW-1:0]                    dst;
    logic [NumFieldExtracts-1:0]        fx_en;
    lgs_cnt_id_t [NumFieldExtracts-1:0] fx_dst;
    logic [NumFieldExtracts-1:0][31:0]  fx_value;
    logic [NumHeaders-1:0]              hdr_mask;
    lgs_csum_role_e                     csum_role;
    logic [CsumPairs-1:0][16:0]         addr_pair;
  } x2_t;

  x2_t                                               x2_d;
  x2_t                                               x2_q;
  lgs_parse_apply_t                                  apply_d;
  lgs_parse_apply_t                                  apply_q;

  // x1: window reads, the run bytes apart
  logic             [NumFieldExtracts-1:0][3:0][7:0] fx_raw;
  logic             [                 1:0][7:0]      total_raw;
  logic             [   CsumAddrBytes-1:0][7:0]      addr_raw;

  for (genvar f = 0; f < NumFieldExtracts; f++) begin : g_fx
    lgs_parse_shift #(
        .OUT_BYTES(4)
    ) u_field (
        .window_i(window_i),
        .pos_i   (step_i.fx_pos[f][7:0]),
        .data_o  (fx_raw[f])
    );
  end

  lgs_parse_shift #(
      .OUT_BYTES(2)
  ) u_total (
      .window_i(window_i),
      .pos_i   (step_i.lc_pos[7:0]),
      .data_o  (total_raw)
  );

  lgs_parse_shift #(
      .OUT_BYTES(CsumAddrBytes)
  ) u_addr (
      .window_i(window_i),
      .pos_i   (step_i.addr_pos),
      .data_o  (addr_raw)
  );

  // x1: the checks of the step
  // the step carries the whole action, and the use cycle has taken the other fields
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_parse_action_t                 action;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [     PosW+1:0] limit;
  logic                              trunc;
  logic                              len_min;
  logic                              stack_full;
  logic              [         15:0] total_len;
  logic              [FrameLenW+2:0] total_end;
  logic                              len_match;
  logic              [       PosW:0] csum_end;
  logic              [     DstW-1:0] stack_off;

  assign action = step_i.action;
  assign limit  = (PosW + 2)'(step_i.limit);

  always_comb begin
    unique case (action.csum)
      CsumIpv4: csum_end = (PosW + 1)'(step_i.cursor) + (PosW + 1)'(CsumIpv4Span);
      CsumIpv6: csum_end = (PosW + 1)'(step_i.cursor) + (PosW + 1)'(CsumIpv6Span);
      CsumTcp, CsumUdp: csum_end = (PosW + 1)'(step_i.cursor) + (PosW + 1)'(CsumL4Span);
      default: csum_end = '0;
    endcase

    // truncation
    trunc = (step_i.trunc0 && action.la_used[1]) || (step_i.trunc1 && action.la_used[0]) ||
        step_i.shift_over || ((PosW + 2)'(step_i.next_cursor) > limit) ||
        ((PosW + 2)'(csum_end) > limit);
    if ((step_i.run_bytes != '0) &&
        ((PosW + 2)'(step_i.run_pos) + (PosW + 2)'(step_i.run_bytes) > limit)) begin
      trunc = 1'b1;
    end
    for (int f = 0; f < NumFieldExtracts; f++) begin
      logic [2:0] size_bytes;
      size_bytes = (action.fx[f].size == FieldSize1) ? 3'd1 :
          (action.fx[f].size == FieldSize2) ? 3'd2 : 3'd4;
      if (action.fx[f].en && ((PosW + 2)'(step_i.fx_pos[f]) + (PosW + 2)'(size_bytes) > limit))
      begin
        trunc = 1'b1;
      end
    end
    if (action.lc_en && ((PosW + 2)'(step_i.lc_pos) + (PosW + 2)'(2) > limit)) begin
      trunc = 1'b1;
    end

    // length field, total length and stack
    len_min = action.shift_len && (step_i.field < LenFieldW'(action.len_min));
    total_len = {total_raw[0], total_raw[1]};
    total_end = (FrameLenW + 3)'(step_i.cursor) + (FrameLenW + 3)'(action.lc_add) +
        (FrameLenW + 3)'(total_len);
    len_match = action.lc_en && (total_end > (FrameLenW + 3)'(step_i.frame_len));
    stack_full = action.stack_en && (step_i.depth >= action.stack_max);
  end

  logic kill_q;
  logic [LocalW-1:0] kill_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q     <= 1'b0;
      kill_ctx_q <= '0;
    end else begin
      kill_q     <= step_i.valid && (step_i.perr != PerrMiss) &&
          (trunc || len_min || len_match || stack_full);
      kill_ctx_q <= step_i.ctx;
    end
  end

  assign kill_o     = kill_q;
  assign kill_ctx_o = kill_ctx_q;
  assign stack_off  = DstW'(step_i.depth) * DstW'(action.stack_stride);

  logic [CsumAddrWords-1:0][15:0] addr_word;
  logic [    CsumPairs-1:0][16:0] addr_pair;

  always_comb begin
    x2_d = '0;
    x2_d.valid = step_i.valid;
    x2_d.ctx = step_i.ctx;

    // final outcome of the step
    if (step_i.perr == PerrMiss) begin
      x2_d.perr = PerrMiss;
    end else if (trunc) begin
      x2_d.perr = PerrTrunc;
    end else if (len_min) begin
      x2_d.perr = PerrLenMin;
    end else if (len_match) begin
      x2_d.perr = PerrLenMatch;
    end else if (stack_full) begin
      x2_d.perr = PerrStack;
    end else begin
      x2_d.perr = step_i.perr;
    end
    x2_d.apply       = (x2_d.perr == PerrNone) || (x2_d.perr == PerrBudget);
    x2_d.last        = step_i.last || !x2_d.apply;
    x2_d.payload_off = x2_d.apply ? CursorW'(step_i.next_cursor) : step_i.cursor;

    // run extract
    x2_d.run_bytes   = step_i.run_bytes;
    x2_d.dst         = DstW'(action.run_dst) + stack_off;

    // field extracts
    for (int f = 0; f < NumFieldExtracts; f++) begin
      logic [31:0] raw;
      raw                = {fx_raw[f][0], fx_raw[f][1], fx_raw[f][2], fx_raw[f][3]};
      x2_d.fx_en[f]      = action.fx[f].en && (action.fx[f].dst.cls != 2'd3);
      x2_d.fx_dst[f].cls = action.fx[f].dst.cls;
      x2_d.fx_dst[f].idx = action.fx[f].dst.idx + 6'(step_i.depth);
      unique case (action.fx[f].size)
        FieldSize1: x2_d.fx_value[f] = {24'h0, raw[31:24]};
        FieldSize2: x2_d.fx_value[f] = {16'h0, raw[31:16]};
        default:    x2_d.fx_value[f] = raw;
      endcase
    end

    // header marks
    for (int m = 0; m < NumMarks; m++) begin
      if (action.mark[m].en) begin
        x2_d.hdr_mask[HdrIdW'(action.mark[m].id+HdrIdW'(step_i.depth))] = 1'b1;
      end
    end

    // checksum role and address sums
    unique case (action.csum)
      CsumIpv4, CsumIpv6, CsumTcp, CsumUdp: x2_d.csum_role = lgs_csum_role_e'(action.csum);
      default:                              x2_d.csum_role = CsumNone;
    endcase
    x2_d.addr_pair = addr_pair;
  end

  // address words summed in pairs. the use cycle has placed the span on the source address of
  // either ip version, and the pairs outside the role are cleared in x2, because the shifter
  // and the pair adder already fill this cycle
  always_comb begin
    for (int i = 0; i < CsumAddrWords; i++) begin
      addr_word[i] = {addr_raw[2*i], addr_raw[2*i+1]};
    end
    for (int j = 0; j < CsumPairs; j++) begin
      addr_pair[j] = 17'(addr_word[2*j]) + 17'(addr_word[2*j+1]);
    end
  end

  // x2: pairs of the role, then the address sum as a balanced tree, folded when the context
  // is written
  logic [  CsumPairs-1:0][16:0] role_pair;
  logic [CsumPairs/2-1:0][17:0] addr_quad;
  logic [            1:0][18:0] addr_half;
  logic [   CsumRawW-1:0]       addr_sum;

  always_comb begin
    for (int j = 0; j < CsumPairs; j++) begin
      unique case (x2_q.csum_role)
        CsumIpv4: role_pair[j] = (j < CsumIpv4Words / 2) ? x2_q.addr_pair[j] : '0;
        CsumIpv6: role_pair[j] = x2_q.addr_pair[j];
        default:  role_pair[j] = '0;
      endcase
    end
    for (int k = 0; k < CsumPairs / 2; k++) begin
      addr_quad[k] = 18'(role_pair[2*k]) + 18'(role_pair[2*k+1]);
    end
    addr_half[0] = 19'(addr_quad[0]) + 19'(addr_quad[1]);
    addr_half[1] = 19'(addr_quad[2]) + 19'(addr_quad[3]);
    addr_sum     = CsumRawW'(addr_half[0]) + CsumRawW'(addr_half[1]);
  end

  // x2: policy, read by the state the step started from one cycle before
  always_comb begin
    apply_d = '0;
    apply_d.valid = x2_q.valid;
    apply_d.ctx = x2_q.ctx;
    apply_d.apply = x2_q.apply;
    apply_d.last = x2_q.last;
    apply_d.perr = x2_q.perr;
    apply_d.policy = x2_q.perr == PerrNone ? PolicyContinue : policy_i;
    apply_d.payload_off = x2_q.payload_off;
    // the run leaf supplies the run bytes beside this record
    apply_d.run_data = '0;
    apply_d.run_bytes = x2_q.run_bytes;
    apply_d.dst = x2_q.dst;
    apply_d.fx_en = x2_q.fx_en;
    apply_d.fx_dst = x2_q.fx_dst;
    apply_d.fx_value = x2_q.fx_value;
    apply_d.hdr_mask = x2_q.hdr_mask;
    apply_d.csum_role = x2_q.csum_role;
    apply_d.csum_off = x2_q.dst[7:0];
    apply_d.csum_raw = addr_sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_q    <= '0;
      apply_q <= '0;
    end else begin
      x2_q    <= x2_d;
      apply_q <= apply_d;
    end
  end

  assign apply_o = apply_q;

  `LGS_ASSERT_KNOWN(ApplyValidKnown_A, apply_q.valid, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(Ipv4WholePairs_A, CsumIpv4Words % 2 == 0)
  `LGS_ASSERT(LastStopsContext_A, x2_q.valid && x2_q.last |-> ##3 !(x2_q.valid && x2_q.ctx == $past
                                  (x2_q.ctx, 3)), clk_i, !rst_ni)
  `LGS_ASSERT(PolicyKnown_A, x2_q.valid && x2_q.last |-> !$isunknown(policy_i), clk_i, !rst_ni)

endmodule
