`include "lgs_assert.svh"

module lgs_parse_ctx_ctrl
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               alloc_i,
    input  lgs_parse_admit_t                   admit_i,
    input  logic                               win_ann_i,
    input  logic                               apply_i,
    input  logic                               last_i,
    // the engine decodes the context of an update
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_parse_update_t                  apply_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               free_i,
    output logic                               active_o,
    output logic                               ready_o,
    output logic                               done_o,
    output lgs_parse_admit_t                   admit_o,
    output logic              [   CursorW-1:0] limit_o,
    output lgs_slot_kind_e                     kind_o,
    output lgs_perr_e                          perr_o,
    output lgs_policy_e                        policy_o,
    output logic              [           8:0] payload_off_o,
    output lgs_csum_info_t                     csum_o,
    output logic              [NumHeaders-1:0] hdr_valid_o
);

  logic                              active_q;
  logic                              ready_q;
  logic                              done_q;
  lgs_slot_kind_e                    kind_q;
  logic             [WordCountW-1:0] words_need_q;
  logic             [WordCountW-1:0] words_got_q;
  lgs_parse_admit_t                  admit_q;
  logic             [   CursorW-1:0] limit_q;
  lgs_perr_e                         perr_q;
  lgs_policy_e                       policy_q;
  logic             [           8:0] payload_off_q;
  logic             [CsumLevelW-1:0] level_q;
  lgs_csum_info_t                    csum_q;
  logic             [NumHeaders-1:0] hdr_valid_q;

  logic             [   CursorW-1:0] alloc_limit;
  logic             [WordCountW-1:0] alloc_words;

  always_comb begin
    alloc_limit = (admit_i.len > FrameLenW'(WindowBytes)) ? CursorW'(WindowBytes) :
        CursorW'(admit_i.len);
    alloc_words = WordCountW'((alloc_limit + CursorW'(BufWordBytes - 1)) >> $clog2(BufWordBytes));
  end

  // slot kind of the finished frame
  lgs_slot_kind_e slot_kind;

  always_comb begin
    if ((apply_data_i.perr == PerrNone) || (apply_data_i.policy == PolicyContinue)) begin
      slot_kind = SlotPkt;
    end else if (apply_data_i.policy == PolicyCpu) begin
      slot_kind = SlotPunt;
    end else begin
      slot_kind = SlotDrop;
    end
  end

  // level a checksum role writes: an ip header after an outer l4 header opens the inner level
  logic [CsumLevelW-1:0] role_level;

  always_comb begin
    role_level = level_q;
    if ((apply_data_i.csum_role inside {CsumIpv4, CsumIpv6}) &&
        (csum_q[level_q].l4_kind != L4None) && (level_q == CsumLevelW'(CsumOuter))) begin
      role_level = CsumLevelW'(CsumInner);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      ready_q       <= 1'b0;
      done_q        <= 1'b0;
      kind_q        <= SlotNone;
      words_need_q  <= '0;
      words_got_q   <= '0;
      admit_q       <= '0;
      limit_q       <= '0;
      perr_q        <= PerrNone;
      policy_q      <= PolicyDrop;
      payload_off_q <= '0;
      level_q       <= '0;
      csum_q        <= '0;
    end else if (alloc_i) begin
      active_q      <= 1'b1;
      ready_q       <= 1'b0;
      done_q        <= 1'b0;
      kind_q        <= SlotNone;
      words_need_q  <= alloc_words;
      words_got_q   <= '0;
      admit_q       <= admit_i;
      limit_q       <= alloc_limit;
      perr_q        <= PerrNone;
      policy_q      <= PolicyContinue;
      payload_off_q <= '0;
      level_q       <= '0;
      csum_q        <= '0;
    end else begin
      // ready from the cycle in which the last word is written, so the first key reads it
      // in the cycle after
      if (win_ann_i) begin
        words_got_q <= words_got_q + 1'b1;
        if (words_got_q + 1'b1 == words_need_q) begin
          ready_q <= 1'b1;
        end
      end

      // checksum records
      if (apply_i) begin
        unique case (apply_data_i.csum_role)
          CsumIpv4, CsumIpv6: begin
            level_q                    <= role_level;
            csum_q[role_level].ip_kind <= (apply_data_i.csum_role == CsumIpv4) ? IpV4 : IpV6;
            csum_q[role_level].ip_off  <= apply_data_i.csum_off;
            csum_q[role_level].l4_kind <= L4None;
            csum_q[role_level].l4_off  <= '0;
            csum_q[role_level].l4_sum  <= lgs_csum_fold(apply_data_i.csum_raw);
          end
          CsumTcp, CsumUdp: begin
            csum_q[level_q].l4_kind <= (apply_data_i.csum_role == CsumTcp) ? L4Tcp : L4Udp;
            csum_q[level_q].l4_off  <= apply_data_i.csum_off;
          end
          default: ;
        endcase
      end

      // finished frame
      if (last_i) begin
        done_q        <= 1'b1;
        ready_q       <= 1'b0;
        kind_q        <= slot_kind;
        perr_q        <= apply_data_i.perr;
        policy_q      <= apply_data_i.policy;
        payload_off_q <= apply_data_i.payload_off;
      end
      if (free_i) begin
        active_q <= 1'b0;
        ready_q  <= 1'b0;
        done_q   <= 1'b0;
      end
    end
  end

  // header valid bits, cleared with the phv
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      hdr_valid_q <= '0;
    end else if (apply_i) begin
      hdr_valid_q <= hdr_valid_q | apply_data_i.hdr_mask;
    end
  end

  assign active_o      = active_q;
  assign ready_o       = ready_q;
  assign done_o        = done_q;
  assign admit_o       = admit_q;
  assign limit_o       = limit_q;
  assign kind_o        = kind_q;
  assign perr_o        = perr_q;
  assign policy_o      = policy_q;
  assign payload_off_o = payload_off_q;
  assign csum_o        = csum_q;
  assign hdr_valid_o   = hdr_valid_q;

  `LGS_ASSERT_NEVER(AllocBusy_A, alloc_i && active_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(FreeNotDone_A, free_i && !done_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WindowOverrun_A, win_ann_i && (words_got_q == words_need_q), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ApplyOnIdle_A, (apply_i || last_i) && (!active_q || done_q), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ApplyUnfilled_A, (apply_i || last_i) && !ready_q, clk_i, !rst_ni)

endmodule
