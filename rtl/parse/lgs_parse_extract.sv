`include "lgs_assert.svh"

module lgs_parse_extract
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  lgs_parse_step_t                         step_i,
    input  logic             [WindowBytes-1:0][7:0] window_i,
    output logic                                    kill_o,
    output logic             [     LocalW-1:0]      kill_ctx_o,
    output logic             [ParseStateW-1:0]      policy_state_o,
    input  lgs_policy_e                             policy_i,
    output logic             [     LocalW-1:0]      sum_ctx_o,
    input  logic             [           15:0]      ip_sum_i,
    output lgs_parse_apply_t                        apply_o
);

  typedef struct packed {
    logic                               valid;
    logic [LocalW-1:0]                  ctx;
    logic                               apply;
    logic                               last;
    lgs_perr_e                          perr;
    logic [ParseStateW-1:0]             state;
    logic [8:0]                         payload_off;
    logic [RunMaxBytes-1:0][7:0]        run_data;
    logic [RunLenW-1:0]                 run_bytes;
    logic [DstW-1:0]                    dst;
    logic [NumFieldExtracts-1:0]        fx_en;
    lgs_cnt_id_t [NumFieldExtracts-1:0] fx_dst;
    logic [NumFieldExtracts-1:0][31:0]  fx_value;
    logic [NumHeaders-1:0]              hdr_mask;
    lgs_csum_role_e                     csum_role;
    logic [CsumBytes-1:0][7:0]          csum_data;
  } x2_t;

  typedef struct packed {
    logic                        valid;
    logic [LocalW-1:0]           ctx;
    logic                        apply;
    logic                        last;
    lgs_perr_e                   perr;
    logic [ParseStateW-1:0]      state;
    logic [8:0]                  payload_off;
    logic [ImageBytes-1:0]       img_en;
    logic [ImageBytes-1:0][7:0]  img_data;
    logic [NumH-1:0]             h_en;
    logic [NumH-1:0][15:0]       h_data;
    logic [NumB-1:0]             b_en;
    logic [NumB-1:0][7:0]        b_data;
    logic [NumHeaders-1:0]       hdr_mask;
    lgs_csum_role_e              csum_role;
    logic [7:0]                  csum_off;
    logic [CsumGroups-1:0][17:0] csum_group;
  } x3_t;

  x2_t                               x2_d;
  x2_t                               x2_q;
  x3_t                               x3_d;
  x3_t                               x3_q;
  lgs_parse_apply_t                  apply_d;
  lgs_parse_apply_t                  apply_q;

  // x1: the checks of the step, and the window reads
  // the step carries the whole entry, and the match stage has used the other fields
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_parse_entry_t                  entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [      PosW+1:0] limit;
  logic             [LookaheadW-1:0] field_bits;
  logic                              used0;
  logic                              used1;
  logic                              trunc;
  logic                              len_min;
  logic                              stack_full;
  logic             [          15:0] total_len;
  logic             [ FrameLenW+2:0] total_end;
  logic                              len_match;
  logic             [        PosW:0] csum_end;
  logic             [      DstW-1:0] stack_off;

  assign entry = step_i.entry;
  assign limit = (PosW + 2)'(step_i.limit);

  always_comb begin
    field_bits = (LookaheadW'((33'h1 << ({1'b0, entry.len_width_m1} + 5'd1)) - 1'b1)) << entry.len_pos;
    used0 = |(entry.mask_la[31:16] | (entry.shift_len ? field_bits[31:16] : 16'h0));
    used1 = |(entry.mask_la[15:0] | (entry.shift_len ? field_bits[15:0] : 16'h0));

    unique case (entry.csum)
      CsumIpv4:
      csum_end = (PosW + 1)'(step_i.cursor) + (PosW + 1)'(CsumIpv4Off + 2 * CsumIpv4Words);
      CsumIpv6:
      csum_end = (PosW + 1)'(step_i.cursor) + (PosW + 1)'(CsumIpv6Off + 2 * CsumIpv6Words);
      CsumTcp, CsumUdp: csum_end = (PosW + 1)'(step_i.cursor) + (PosW + 1)'(2 * CsumL4Words);
      default: csum_end = '0;
    endcase

    // truncation
    trunc = (step_i.trunc0 && used0) || (step_i.trunc1 && used1) || step_i.shift_over ||
        ((PosW + 2)'(step_i.next_cursor) > limit) || ((PosW + 2)'(csum_end) > limit);
    if ((step_i.run_bytes != '0) &&
        ((PosW + 2)'(step_i.run_pos) + (PosW + 2)'(step_i.run_bytes) > limit)) begin
      trunc = 1'b1;
    end
    for (int f = 0; f < NumFieldExtracts; f++) begin
      logic [2:0] size_bytes;
      size_bytes = (entry.fx[f].size == FieldSize1) ? 3'd1 :
          (entry.fx[f].size == FieldSize2) ? 3'd2 : 3'd4;
      if (entry.fx[f].en && ((PosW + 2)'(step_i.fx_pos[f]) + (PosW + 2)'(size_bytes) > limit)) begin
        trunc = 1'b1;
      end
    end
    if (entry.lc_en && ((PosW + 2)'(step_i.lc_pos) + (PosW + 2)'(2) > limit)) begin
      trunc = 1'b1;
    end

    // length field, total length and stack
    len_min = entry.shift_len && (step_i.field < LenFieldW'(entry.len_min));
    total_len = {window_i[step_i.lc_pos[7:0]], window_i[8'(step_i.lc_pos+1'b1)]};
    total_end = (FrameLenW + 3)'(step_i.cursor) + (FrameLenW + 3)'(entry.lc_add) +
        (FrameLenW + 3)'(total_len);
    len_match = entry.lc_en && (total_end > (FrameLenW + 3)'(step_i.frame_len));
    stack_full = entry.stack_en && (step_i.depth >= entry.stack_max);
  end

  assign kill_o     = step_i.valid && (step_i.perr != PerrMiss) &&
      (trunc || len_min || len_match || stack_full);
  assign kill_ctx_o = step_i.ctx;
  assign stack_off = DstW'(step_i.depth) * DstW'(entry.stack_stride);

  always_comb begin
    x2_d = '0;
    x2_d.valid = step_i.valid;
    x2_d.ctx = step_i.ctx;
    x2_d.state = step_i.state;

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
    x2_d.apply = (x2_d.perr == PerrNone) || (x2_d.perr == PerrBudget);
    x2_d.last = step_i.last || !x2_d.apply;
    x2_d.payload_off = x2_d.apply ? CursorW'(step_i.next_cursor) : step_i.cursor;

    // run extract source
    for (int i = 0; i < RunMaxBytes; i++) begin
      x2_d.run_data[i] = window_i[8'(step_i.run_pos[7:0]+8'(i))];
    end
    x2_d.run_bytes = step_i.run_bytes;
    x2_d.dst       = DstW'(entry.run_dst) + stack_off;

    // field extracts
    for (int f = 0; f < NumFieldExtracts; f++) begin
      logic [31:0] raw;
      for (int b = 0; b < 4; b++) begin
        raw[31-8*b-:8] = window_i[8'(step_i.fx_pos[f][7:0]+8'(b))];
      end
      x2_d.fx_en[f]      = entry.fx[f].en && (entry.fx[f].dst.cls != 2'd3);
      x2_d.fx_dst[f].cls = entry.fx[f].dst.cls;
      x2_d.fx_dst[f].idx = entry.fx[f].dst.idx + 6'(step_i.depth);
      unique case (entry.fx[f].size)
        FieldSize1: x2_d.fx_value[f] = {24'h0, raw[31:24]};
        FieldSize2: x2_d.fx_value[f] = {16'h0, raw[31:16]};
        default:    x2_d.fx_value[f] = raw;
      endcase
    end

    // header marks
    for (int m = 0; m < NumMarks; m++) begin
      if (entry.mark[m].en) begin
        x2_d.hdr_mask[HdrIdW'(entry.mark[m].id+HdrIdW'(step_i.depth))] = 1'b1;
      end
    end

    // checksum source bytes
    unique case (entry.csum)
      CsumIpv4, CsumIpv6, CsumTcp, CsumUdp: x2_d.csum_role = lgs_csum_role_e'(entry.csum);
      default:                              x2_d.csum_role = CsumNone;
    endcase
    for (int i = 0; i < CsumBytes; i++) begin
      x2_d.csum_data[i] = window_i[8'(step_i.cursor[7:0]+8'(i))];
    end
  end

  // x2: placement and partial sums
  logic [ImageBytes*8-1:0] run_wide;
  logic [ImageBytes-1:0] run_mask;
  logic [CsumIpv6Words-1:0][15:0] csum_word;

  always_comb begin
    x3_d             = '0;
    x3_d.valid       = x2_q.valid;
    x3_d.ctx         = x2_q.ctx;
    x3_d.apply       = x2_q.apply;
    x3_d.last        = x2_q.last;
    x3_d.perr        = x2_q.perr;
    x3_d.state       = x2_q.state;
    x3_d.payload_off = x2_q.payload_off;
    x3_d.hdr_mask    = x2_q.hdr_mask;
    x3_d.csum_role   = x2_q.csum_role;
    x3_d.csum_off    = x2_q.dst[7:0];

    // run bytes shifted to their image position
    run_wide         = (ImageBytes * 8)'(x2_q.run_data) << {x2_q.dst[7:0], 3'b000};
    run_mask         = ((ImageBytes'(1) << x2_q.run_bytes) - 1'b1) << x2_q.dst[7:0];
    if (x2_q.dst >= DstW'(ImageBytes)) begin
      run_mask = '0;
    end
    x3_d.img_data = run_wide;
    x3_d.img_en   = run_mask;

    // field extracts, later ones win
    for (int f = 0; f < NumFieldExtracts; f++) begin
      if (x2_q.fx_en[f]) begin
        unique case (x2_q.fx_dst[f].cls)
          CntB: begin
            x3_d.b_en[x2_q.fx_dst[f].idx]   = 1'b1;
            x3_d.b_data[x2_q.fx_dst[f].idx] = x2_q.fx_value[f][7:0];
          end
          CntH: begin
            x3_d.h_en[x2_q.fx_dst[f].idx]   = 1'b1;
            x3_d.h_data[x2_q.fx_dst[f].idx] = x2_q.fx_value[f][15:0];
          end
          default: begin
            for (int b = 0; b < 4; b++) begin
              x3_d.img_en[{x2_q.fx_dst[f].idx, 2'(b)}]   = 1'b1;
              x3_d.img_data[{x2_q.fx_dst[f].idx, 2'(b)}] = x2_q.fx_value[f][31-8*b-:8];
            end
          end
        endcase
      end
    end

    // checksum words of the role
    for (int i = 0; i < CsumIpv6Words; i++) begin
      csum_word[i] = '0;
      unique case (x2_q.csum_role)
        CsumIpv4: begin
          if (i < CsumIpv4Words) begin
            csum_word[i] = {x2_q.csum_data[CsumIpv4Off+2*i], x2_q.csum_data[CsumIpv4Off+2*i+1]};
          end
        end
        CsumIpv6: begin
          csum_word[i] = {x2_q.csum_data[CsumIpv6Off+2*i], x2_q.csum_data[CsumIpv6Off+2*i+1]};
        end
        CsumTcp, CsumUdp: begin
          if (i < CsumL4Words) begin
            csum_word[i] = {x2_q.csum_data[2*i], x2_q.csum_data[2*i+1]};
          end
        end
        default: csum_word[i] = '0;
      endcase
    end
    for (int g = 0; g < CsumGroups; g++) begin
      x3_d.csum_group[g] = 18'(csum_word[4*g]) + 18'(csum_word[4*g+1]) +
                           18'(csum_word[4*g+2]) + 18'(csum_word[4*g+3]);
    end
  end

  // x3: sum total and policy
  assign sum_ctx_o      = x3_q.ctx;
  assign policy_state_o = x3_q.state;

  always_comb begin
    apply_d             = '0;
    apply_d.valid       = x3_q.valid;
    apply_d.ctx         = x3_q.ctx;
    apply_d.apply       = x3_q.apply;
    apply_d.last        = x3_q.last;
    apply_d.perr        = x3_q.perr;
    apply_d.policy      = x3_q.perr == PerrNone ? PolicyContinue : policy_i;
    apply_d.payload_off = x3_q.payload_off;
    apply_d.img_en      = x3_q.img_en;
    apply_d.img_data    = x3_q.img_data;
    apply_d.h_en        = x3_q.h_en;
    apply_d.h_data      = x3_q.h_data;
    apply_d.b_en        = x3_q.b_en;
    apply_d.b_data      = x3_q.b_data;
    apply_d.hdr_mask    = x3_q.hdr_mask;
    apply_d.csum_role   = x3_q.csum_role;
    apply_d.csum_off    = x3_q.csum_off;
    unique case (x3_q.csum_role)
      CsumIpv4, CsumIpv6: begin
        apply_d.csum_raw = CsumRawW'(x3_q.csum_group[0]) + CsumRawW'(x3_q.csum_group[1]) +
                           CsumRawW'(x3_q.csum_group[2]) + CsumRawW'(x3_q.csum_group[3]);
      end
      CsumTcp, CsumUdp: begin
        apply_d.csum_raw = CsumRawW'(ip_sum_i) + CsumRawW'(x3_q.csum_group[0]);
      end
      default: apply_d.csum_raw = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x2_q    <= '0;
      x3_q    <= '0;
      apply_q <= '0;
    end else begin
      x2_q    <= x2_d;
      x3_q    <= x3_d;
      apply_q <= apply_d;
    end
  end

  assign apply_o = apply_q;

  `LGS_ASSERT_KNOWN(ApplyValidKnown_A, apply_q.valid, clk_i, !rst_ni)
  `LGS_ASSERT(LastStopsContext_A, x2_q.valid && x2_q.last |-> ##2 !(x2_q.valid && x2_q.ctx == $past
                                  (x2_q.ctx, 2)), clk_i, !rst_ni)
  `LGS_ASSERT(PolicyKnown_A, x3_q.valid && x3_q.last |-> !$isunknown(policy_i), clk_i, !rst_ni)

endmodule
