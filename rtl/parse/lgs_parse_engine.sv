`include "lgs_assert.svh"

module lgs_parse_engine
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                alloc_valid_i,
    input  logic              [          LocalW-1:0]            alloc_ctx_i,
    input  lgs_parse_admit_t                                    alloc_i,
    input  lgs_parse_init_t                                     init_i,
    input  lgs_parse_win_wr_t [        NumPorts-1:0]            win_wr_i,
    output logic              [            KeyW-1:0]            key_o,
    input  logic              [ParseTcamEntries-1:0]            match_i,
    output logic              [ParseTcamEntries-1:0]            match_o,
    input  logic                                                hit_i,
    input  lgs_parse_entry_t                                    entry_i,
    output logic              [     ParseStateW-1:0]            policy_state_o,
    input  lgs_policy_e                                         policy_i,
    output logic              [    CtxPerEngine-1:0]            active_o,
    output logic              [    CtxPerEngine-1:0]            done_o,
    output logic              [    CtxPerEngine-1:0][PortW-1:0] port_o,
    output logic              [    CtxPerEngine-1:0][ SeqW-1:0] seq_o,
    output lgs_parse_result_t [    CtxPerEngine-1:0]            result_o,
    input  logic              [    CtxPerEngine-1:0]            free_i
);

  typedef struct packed {
    logic                        valid;
    logic [LocalW-1:0]           ctx;
    logic [KeyW-1:0]             key;
    logic [ParseTcamEntries-1:0] hits;
    logic                        trunc0;
    logic                        trunc1;
  } match_t;

  // context control
  logic             [CtxPerEngine-1:0]                              active_q;
  logic             [CtxPerEngine-1:0]                              term_q;
  logic             [CtxPerEngine-1:0]                              done_q;
  logic             [CtxPerEngine-1:0][ WordCountW-1:0]             words_need_q;
  logic             [CtxPerEngine-1:0][ WordCountW-1:0]             words_got_q;
  logic             [CtxPerEngine-1:0][ParseStateW-1:0]             state_q;
  logic             [CtxPerEngine-1:0][    CursorW-1:0]             cursor_q;
  logic             [CtxPerEngine-1:0][            7:0]             off0_q;
  logic             [CtxPerEngine-1:0][            7:0]             off1_q;
  logic             [CtxPerEngine-1:0][      StepW-1:0]             steps_q;
  logic             [CtxPerEngine-1:0][  NumStacks-1:0][DepthW-1:0] depth_q;
  logic             [      LocalW-1:0]                              rr_q;

  // context data
  lgs_parse_admit_t [CtxPerEngine-1:0]                              admit_q;
  logic             [CtxPerEngine-1:0][    CursorW-1:0]             limit_q;
  logic             [CtxPerEngine-1:0][WindowBytes-1:0][       7:0] window_q;
  logic             [CtxPerEngine-1:0][ ImageBytes-1:0][       7:0] img_q;
  logic             [CtxPerEngine-1:0][       NumH-1:0][      15:0] h_q;
  logic             [CtxPerEngine-1:0][       NumB-1:0][       7:0] b_q;
  logic             [CtxPerEngine-1:0][ NumHeaders-1:0]             hdr_valid_q;
  lgs_perr_e        [CtxPerEngine-1:0]                              perr_q;
  lgs_policy_e      [CtxPerEngine-1:0]                              policy_q;
  logic             [CtxPerEngine-1:0][            8:0]             payload_off_q;
  lgs_csum_info_t   [CtxPerEngine-1:0]                              csum_q;
  logic             [CtxPerEngine-1:0][           15:0]             ip_sum_q;

  match_t                                                           match_d;
  match_t                                                           match_q;
  lgs_parse_step_t                                                  step_d;
  lgs_parse_step_t                                                  step_q;
  lgs_parse_apply_t                                                 apply;
  logic                                                             kill;
  logic             [      LocalW-1:0]                              kill_ctx;
  logic             [      LocalW-1:0]                              sum_ctx;

  // window words and their count
  logic             [CtxPerEngine-1:0]                              win_we;
  logic             [CtxPerEngine-1:0][   WordIdxW-1:0]             win_word;
  logic             [CtxPerEngine-1:0][   BufWordW-1:0]             win_data;

  always_comb begin
    win_we   = '0;
    win_word = '0;
    win_data = '0;
    for (int l = 0; l < CtxPerEngine; l++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (win_wr_i[p].valid && (win_wr_i[p].ctx == CtxW'(l))) begin
          win_we[l]   = 1'b1;
          win_word[l] = win_wr_i[p].word;
          win_data[l] = win_wr_i[p].data;
        end
      end
    end
  end

  // step select
  logic [CtxPerEngine-1:0] ready;
  logic                    pick_valid;
  logic [      LocalW-1:0] pick;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      ready[l] = active_q[l] && !term_q[l] && (words_got_q[l] == words_need_q[l]) &&
                 !(match_q.valid && (match_q.ctx == LocalW'(l)));
    end
    pick_valid = |ready;
    pick       = '0;
    for (int i = CtxPerEngine - 1; i >= 0; i--) begin
      if (ready[i]) pick = LocalW'(i);
    end
    for (int i = CtxPerEngine - 1; i >= 0; i--) begin
      if (ready[i] && (LocalW'(i) >= rr_q)) pick = LocalW'(i);
    end
  end

  // key stage: lookahead bytes at the two offsets
  logic [       PosW-1:0]      pos0;
  logic [       PosW-1:0]      pos1;
  logic [WindowBytes-1:0][7:0] pick_window;

  function automatic logic [7:0] window_byte(logic [WindowBytes-1:0][7:0] window,
                                             logic [PosW-1:0] pos, logic [CursorW-1:0] limit);
    return (pos < PosW'(limit)) ? window[pos[7:0]] : 8'h00;
  endfunction

  always_comb begin
    pick_window = window_q[pick];
    pos0 = PosW'(cursor_q[pick]) + PosW'(off0_q[pick]);
    pos1 = PosW'(cursor_q[pick]) + PosW'(off1_q[pick]);
    match_d.valid = pick_valid;
    match_d.ctx = pick;
    match_d.key = {
      state_q[pick],
      window_byte(pick_window, pos0, limit_q[pick]),
      window_byte(pick_window, pos0 + 1'b1, limit_q[pick]),
      window_byte(pick_window, pos1, limit_q[pick]),
      window_byte(pick_window, pos1 + 1'b1, limit_q[pick])
    };
    match_d.hits = match_i;
    match_d.trunc0 = (pos0 + PosW'(2)) > PosW'(limit_q[pick]);
    match_d.trunc1 = (pos1 + PosW'(2)) > PosW'(limit_q[pick]);
  end

  // match stage: entry, next state and cursor. the error checks are left to the first extract
  // stage, which stops the context before its next step reaches this stage
  lgs_parse_entry_t                  entry;
  logic             [    LocalW-1:0] mc;
  logic             [   CursorW-1:0] cur;
  logic             [    DepthW-1:0] depth;
  logic             [LookaheadW-1:0] lookahead;
  logic             [LookaheadW-1:0] field_bits;
  logic             [ LenFieldW-1:0] field;
  logic             [    ShiftW-1:0] scaled;
  logic                              shift_over;
  logic             [        PosW:0] next_cursor;
  logic                              budget;

  assign key_o   = match_d.key;
  assign match_o = match_q.hits;

  always_comb begin
    entry = entry_i;
    mc = match_q.ctx;
    cur = cursor_q[mc];
    depth = entry.stack_en ? depth_q[mc][entry.stack_id] : '0;
    lookahead = match_q.key[LookaheadW-1:0];
    field_bits = (LookaheadW'((33'h1 << ({1'b0, entry.len_width_m1} + 5'd1)) - 1'b1)) << entry.len_pos;
    field = LenFieldW'((lookahead & field_bits) >> entry.len_pos);

    // the cursor adder is 11 bits wide, a scaled field beyond that is past the window anyway
    scaled = entry.shift_len ? ShiftW'(field) << entry.len_scale : '0;
    shift_over = |scaled[ShiftW-1:PosW];
    next_cursor = (PosW + 1)'(cur) + (PosW + 1)'(scaled[PosW-1:0]) + (PosW + 1)'(entry.shift);
    budget = !entry.accept && (steps_q[mc] == StepW'(ParseBudget - 1));

    step_d = '0;
    step_d.valid = match_q.valid && !term_q[mc];
    step_d.ctx = mc;
    if (!hit_i) begin
      step_d.perr = PerrMiss;
    end else if (budget) begin
      step_d.perr = PerrBudget;
    end else begin
      step_d.perr = PerrNone;
    end
    step_d.last = !hit_i || entry.accept || budget;
    step_d.state = state_q[mc];
    step_d.cursor = cur;
    step_d.next_cursor = next_cursor;
    step_d.shift_over = shift_over;
    step_d.limit = limit_q[mc];
    step_d.trunc0 = match_q.trunc0;
    step_d.trunc1 = match_q.trunc1;
    step_d.field = field;
    step_d.frame_len = admit_q[mc].len;
    step_d.depth = depth;
    step_d.run_pos = PosW'(cur) + PosW'(entry.run_off);
    step_d.run_bytes = (entry.run_len > RunLenW'(RunMaxBytes)) ? RunLenW'(RunMaxBytes) :
        entry.run_len;
    for (int f = 0; f < NumFieldExtracts; f++) begin
      step_d.fx_pos[f] = PosW'(cur) + PosW'(entry.fx[f].off);
    end
    step_d.lc_pos = PosW'(cur) + PosW'(entry.lc_off);
    step_d.entry  = entry;
  end

  // extraction pipeline
  lgs_parse_extract u_extract (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_q),
      .window_i      (window_q[step_q.ctx]),
      .kill_o        (kill),
      .kill_ctx_o    (kill_ctx),
      .policy_state_o(policy_state_o),
      .policy_i      (policy_i),
      .sum_ctx_o     (sum_ctx),
      .ip_sum_i      (ip_sum_q[sum_ctx]),
      .apply_o       (apply)
  );

  // pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      step_q  <= '0;
      rr_q    <= '0;
    end else begin
      match_q <= match_d;
      step_q  <= step_d;
      if (pick_valid) begin
        rr_q <= (pick == LocalW'(CtxPerEngine - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  // new contexts
  logic [CursorW-1:0]    alloc_limit;
  logic [WordCountW-1:0] alloc_words;

  always_comb begin
    alloc_limit = (alloc_i.len > FrameLenW'(WindowBytes)) ? CursorW'(WindowBytes) :
        CursorW'(alloc_i.len);
    alloc_words = WordCountW'((alloc_limit + CursorW'(BufWordBytes - 1)) >> $clog2(BufWordBytes));
  end

  // context state, one register set per context
  for (genvar l = 0; l < CtxPerEngine; l++) begin : g_ctx
    logic alloc_here;
    logic step_here;
    logic kill_here;
    logic apply_here;
    logic last_here;

    assign alloc_here = alloc_valid_i && (alloc_ctx_i == LocalW'(l));
    assign step_here  = step_d.valid && (mc == LocalW'(l));
    assign kill_here  = kill && (kill_ctx == LocalW'(l));
    assign apply_here = apply.valid && apply.apply && (apply.ctx == LocalW'(l));
    assign last_here  = apply.valid && apply.last && (apply.ctx == LocalW'(l));

    // control
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[l]      <= 1'b0;
        term_q[l]        <= 1'b0;
        done_q[l]        <= 1'b0;
        words_need_q[l]  <= '0;
        words_got_q[l]   <= '0;
        state_q[l]       <= '0;
        cursor_q[l]      <= '0;
        off0_q[l]        <= '0;
        off1_q[l]        <= '0;
        steps_q[l]       <= '0;
        depth_q[l]       <= '0;
        admit_q[l]       <= '0;
        limit_q[l]       <= '0;
        perr_q[l]        <= PerrNone;
        policy_q[l]      <= PolicyDrop;
        payload_off_q[l] <= '0;
      end else if (alloc_here) begin
        active_q[l]      <= 1'b1;
        term_q[l]        <= 1'b0;
        done_q[l]        <= 1'b0;
        words_need_q[l]  <= alloc_words;
        words_got_q[l]   <= '0;
        state_q[l]       <= init_i.state;
        cursor_q[l]      <= '0;
        off0_q[l]        <= init_i.off0;
        off1_q[l]        <= init_i.off1;
        steps_q[l]       <= '0;
        depth_q[l]       <= '0;
        admit_q[l]       <= alloc_i;
        limit_q[l]       <= alloc_limit;
        perr_q[l]        <= PerrNone;
        policy_q[l]      <= PolicyContinue;
        payload_off_q[l] <= '0;
      end else begin
        if (win_we[l]) begin
          words_got_q[l] <= words_got_q[l] + 1'b1;
        end

        // step results
        if (step_here && hit_i) begin
          state_q[l]  <= entry.next_state;
          cursor_q[l] <= CursorW'(next_cursor);
          off0_q[l]   <= entry.next_off0;
          off1_q[l]   <= entry.next_off1;
          steps_q[l]  <= steps_q[l] + 1'b1;
          for (int k = 0; k < NumStacks; k++) begin
            if (entry.stack_en && (entry.stack_id == StackIdW'(k))) begin
              depth_q[l][k] <= depth + 1'b1;
            end
          end
        end
        if ((step_here && step_d.last) || kill_here) begin
          term_q[l] <= 1'b1;
        end

        // finished frame, and its release, which can fall in the same cycle
        if (last_here) begin
          done_q[l]        <= 1'b1;
          perr_q[l]        <= apply.perr;
          policy_q[l]      <= apply.policy;
          payload_off_q[l] <= apply.payload_off;
        end
        if (free_i[l]) begin
          active_q[l] <= 1'b0;
          done_q[l]   <= 1'b0;
        end
      end
    end

    // window
    always_ff @(posedge clk_i) begin
      for (int w = 0; w < WindowWords; w++) begin
        if (win_we[l] && (win_word[l] == WordIdxW'(w))) begin
          window_q[l][w*BufWordBytes+:BufWordBytes] <= win_data[l];
        end
      end
    end

    // phv
    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        img_q[l]       <= '0;
        h_q[l]         <= '0;
        b_q[l]         <= '0;
        hdr_valid_q[l] <= '0;
        csum_q[l]      <= '0;
        ip_sum_q[l]    <= '0;
      end else if (apply_here) begin
        for (int k = 0; k < ImageBytes; k++) begin
          if (apply.img_en[k]) img_q[l][k] <= apply.img_data[k];
        end
        for (int i = 0; i < NumH; i++) begin
          if (apply.h_en[i]) h_q[l][i] <= apply.h_data[i];
        end
        for (int i = 0; i < NumB; i++) begin
          if (apply.b_en[i]) b_q[l][i] <= apply.b_data[i];
        end
        hdr_valid_q[l] <= hdr_valid_q[l] | apply.hdr_mask;
        unique case (apply.csum_role)
          CsumIpv4, CsumIpv6: begin
            csum_q[l].ip_kind <= (apply.csum_role == CsumIpv4) ? IpV4 : IpV6;
            csum_q[l].ip_off  <= apply.csum_off;
            csum_q[l].l4_kind <= L4None;
            csum_q[l].l4_off  <= '0;
            csum_q[l].l4_sum  <= lgs_csum_fold(apply.csum_raw);
            ip_sum_q[l]       <= lgs_csum_fold(apply.csum_raw);
          end
          CsumTcp, CsumUdp: begin
            csum_q[l].l4_kind <= (apply.csum_role == CsumTcp) ? L4Tcp : L4Udp;
            csum_q[l].l4_off  <= apply.csum_off;
            csum_q[l].l4_sum  <= lgs_csum_fold(apply.csum_raw);
          end
          default: ;
        endcase
      end
    end
  end

  // finished slots
  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      lgs_parse_result_t r;
      r = '0;
      if (perr_q[l] == PerrNone || policy_q[l] == PolicyContinue) begin
        r.kind = SlotPkt;
      end else if (policy_q[l] == PolicyCpu) begin
        r.kind = SlotPunt;
      end else begin
        r.kind = SlotDrop;
      end
      r.epoch       = admit_q[l].epoch;
      r.port        = admit_q[l].port;
      r.policy      = policy_q[l];
      r.hdr_valid   = hdr_valid_q[l];
      r.perr        = perr_q[l];
      r.payload_off = payload_off_q[l];
      r.frame_len   = admit_q[l].len;
      r.buf_ptr     = admit_q[l].ptr;
      r.ts_ingress  = admit_q[l].ts_ingress;
      r.csum        = csum_q[l];
      for (int i = 0; i < NumW; i++) begin
        r.phv.w[i] = {img_q[l][4*i], img_q[l][4*i+1], img_q[l][4*i+2], img_q[l][4*i+3]};
      end
      r.phv.h                   = h_q[l];
      r.phv.b                   = b_q[l];
      r.phv.b[CntIngressPort]   = 8'(admit_q[l].port);
      r.phv.b[CntParseError]    = 8'(perr_q[l]);
      r.phv.b[CntEgressPort]    = 8'(admit_q[l].port);
      r.phv.b[CntEgressQueue]   = '0;
      r.phv.b[CntEgressFlags]   = '0;
      r.phv.b[CntMirrorSession] = '0;
      r.phv.h[CntFrameLen]      = 16'(admit_q[l].len);
      r.phv.h[CntIngressTimeLo] = admit_q[l].ts_ingress[15:0];
      r.phv.h[CntIngressTimeHi] = admit_q[l].ts_ingress[31:16];
      result_o[l]               = r;
    end
  end

  assign active_o = active_q;

  // a frame can be chosen for output in the cycle its last step is applied, because the
  // arbiter reads the context one cycle later
  always_comb begin
    done_o = done_q;
    if (apply.valid && apply.last) done_o[apply.ctx] = 1'b1;
  end
  for (genvar l = 0; l < CtxPerEngine; l++) begin : g_ctx_out
    assign port_o[l] = admit_q[l].port;
    assign seq_o[l]  = admit_q[l].seq;
  end

  `LGS_ASSERT_NEVER(AllocBusy_A, alloc_valid_i && active_q[alloc_ctx_i], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(FreeNotDone_A, (free_i & ~done_o) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WindowIdle_A, (win_we & ~active_q) != '0, clk_i, !rst_ni)
  for (genvar l = 0; l < CtxPerEngine; l++) begin : g_ctx_assert
    `LGS_ASSERT_NEVER(WindowOverrun_A, win_we[l] && (words_got_q[l] == words_need_q[l]), clk_i,
                      !rst_ni)
  end
  `LGS_ASSERT_NEVER(StepOnIdle_A, step_d.valid && !active_q[mc], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ApplyOnIdle_A, apply.valid && (!active_q[apply.ctx] || done_q[apply.ctx]),
                    clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(BudgetOverrun_A, step_d.valid && steps_q[mc] >= StepW'(ParseBudget), clk_i,
                    !rst_ni)

endmodule
