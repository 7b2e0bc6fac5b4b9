`include "lgs_assert.svh"

module lgs_parse_step
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    alloc_valid_i,
    input  logic                [      LocalW-1:0]                  alloc_ctx_i,
    input  logic                                                    alloc_bank_i,
    input  lgs_parse_init_t     [             1:0]                  init_i,
    input  lgs_parse_ctx_view_t [CtxPerEngine-1:0]                  view_i,
    // only the context and the valid of the key cycle are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_parse_key_t                                          key_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lgs_parse_read_t                                         read_i,
    input  logic                                                    kill_i,
    input  logic                [      LocalW-1:0]                  kill_ctx_i,
    input  logic                [    NumPorts-1:0][       SeqW-1:0] head_seq_i,
    input  logic                [    NumPorts-1:0]                  over_share_i,
    output logic                                                    pick_valid_o,
    output logic                [      LocalW-1:0]                  pick_o,
    output lgs_parse_loop_t     [CtxPerEngine-1:0]                  loop_o,
    output logic                [CtxPerEngine-1:0]                  late_o,
    output logic                [    NumPorts-1:0][EngineSlotW-1:0] first_o,
    output lgs_parse_step_t                                         step_o
);

  lgs_parse_loop_t   [CtxPerEngine-1:0] loop_q;
  logic              [CtxPerEngine-1:0] term_q;
  logic              [CtxPerEngine-1:0] started_q;
  logic                                 pick_valid_q;
  logic              [      LocalW-1:0] pick_q;
  logic              [      LocalW-1:0] rr_q;
  lgs_parse_step_t                      step_d;
  lgs_parse_step_t                      step_q;

  // use of the entry
  lgs_parse_action_t                    action;
  logic              [      LocalW-1:0] uc;
  // the lookahead positions of the context were used in the key cycle
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_parse_loop_t                      cv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [      DepthW-1:0] depth;
  logic              [  LookaheadW-1:0] field_bits;
  logic              [   LenFieldW-1:0] field;
  logic              [      ShiftW-1:0] scaled;
  logic              [          PosW:0] next_cursor;
  logic              [     CursorW-1:0] cursor;
  logic                                 budget;
  logic              [             7:0] addr_off;

  always_comb begin
    action = read_i.action;
    uc = read_i.ctx;
    cv = loop_q[uc];
    depth = action.stack_en ? cv.depth[action.stack_id] : '0;
    field_bits = LookaheadW'((33'h1 << ({1'b0, action.len_width_m1} + 5'd1)) - 1'b1);
    field = LenFieldW'((read_i.lookahead >> action.len_pos) & field_bits);

    // the cursor adder is 11 bits wide, a scaled field beyond that is past the window anyway
    scaled = action.shift_len ? ShiftW'(field) << action.len_scale : '0;
    next_cursor = (PosW + 1)'(cv.cursor) + (PosW + 1)'(scaled[PosW-1:0]) +
        (PosW + 1)'(action.shift);
    cursor = CursorW'(next_cursor);
    budget = !action.accept && (cv.steps == StepW'(ParseBudget - 1));

    step_d = '0;
    step_d.valid = read_i.valid && !term_q[uc] && !(kill_i && (kill_ctx_i == uc));
    step_d.ctx = uc;
    step_d.bank = cv.bank;
    if (!read_i.hit) begin
      step_d.perr = PerrMiss;
    end else if (budget) begin
      step_d.perr = PerrBudget;
    end else begin
      step_d.perr = PerrNone;
    end
    step_d.last = !read_i.hit || action.accept || budget;
    step_d.state = cv.state;
    step_d.cursor = cv.cursor;
    step_d.next_cursor = next_cursor;
    step_d.shift_over = |scaled[ShiftW-1:PosW];
    step_d.limit = view_i[uc].limit;
    step_d.trunc0 = read_i.trunc0;
    step_d.trunc1 = read_i.trunc1;
    step_d.field = field;
    step_d.frame_len = view_i[uc].frame_len;
    step_d.depth = depth;
    step_d.run_pos = PosW'(cv.cursor) + PosW'(action.run_off);
    step_d.run_bytes = (action.run_len > RunLenW'(RunMaxBytes)) ? RunLenW'(RunMaxBytes) :
        action.run_len;
    for (int f = 0; f < NumFieldExtracts; f++) begin
      step_d.fx_pos[f] = PosW'(cv.cursor) + PosW'(action.fx[f].off);
    end
    step_d.lc_pos   = PosW'(cv.cursor) + PosW'(action.lc_off);
    addr_off        = (action.csum == CsumIpv4) ? 8'(CsumIpv4Off) : 8'(CsumIpv6Off);
    step_d.addr_pos = 8'(cv.cursor) + addr_off;
    step_d.action   = action;
  end

  // next key cycle, chosen one cycle ahead. a context is out while it is in the key or the
  // read cycle, or in the use cycle with its last step. the free contexts are ranked by tier
  // (within the first YieldSteps steps and the port's step share, within them but over the
  // share, past them), then the port's head frame, then started before new, and round-robin
  // among equals. started frames go first so that a new frame only fills a free slot
  localparam int unsigned NumRanks = 12;
  localparam int unsigned RankW = $clog2(NumRanks);

  logic [CtxPerEngine-1:0]                   eighth_q;
  logic [CtxPerEngine-1:0]                   first_class;
  logic [CtxPerEngine-1:0]                   long_frame;
  logic [CtxPerEngine-1:0]                   head_q;
  logic [CtxPerEngine-1:0]                   late_q;
  logic [CtxPerEngine-1:0]                   free;
  logic [CtxPerEngine-1:0]                   in_use;
  logic [CtxPerEngine-1:0][             1:0] tier;
  logic [CtxPerEngine-1:0][       RankW-1:0] rank;
  logic [    NumRanks-1:0][CtxPerEngine-1:0] rank_mask;
  logic [CtxPerEngine-1:0]                   ahead;
  logic                                      ending;
  logic                                      stay_valid;
  logic [      LocalW-1:0]                   stay;
  logic                                      leave_valid;
  logic [      LocalW-1:0]                   leave;
  logic                                      next_valid;
  logic [      LocalW-1:0]                   next;

  function automatic logic [LocalW:0] choose(logic [CtxPerEngine-1:0] open,
                                             logic [NumRanks-1:0][CtxPerEngine-1:0] ranks,
                                             logic [CtxPerEngine-1:0] from_rr);
    logic [CtxPerEngine-1:0] cand;
    logic [      LocalW-1:0] index;
    cand = '0;
    for (int k = NumRanks - 1; k >= 0; k--) begin
      if ((open & ranks[k]) != '0) cand = open & ranks[k];
    end
    index = '0;
    for (int i = CtxPerEngine - 1; i >= 0; i--) begin
      if (cand[i]) index = LocalW'(i);
    end
    for (int i = CtxPerEngine - 1; i >= 0; i--) begin
      if (cand[i] && from_rr[i]) index = LocalW'(i);
    end
    return {cand != '0, index};
  endfunction

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      first_class[l] = !term_q[l] && (loop_q[l].steps < StepW'(YieldSteps)) && !eighth_q[l];
      long_frame[l] = started_q[l] && !term_q[l] &&
          ((loop_q[l].steps >= StepW'(YieldSteps)) || eighth_q[l]);
      free[l] = view_i[l].ready && !term_q[l] &&
          !(kill_i && (kill_ctx_i == LocalW'(l))) &&
          !(pick_valid_q && (pick_q == LocalW'(l))) &&
          !(key_i.valid && (key_i.ctx == LocalW'(l)));
      in_use[l] = uc == LocalW'(l);
      ahead[l] = LocalW'(l) >= rr_q;
    end

    // rank
    for (int l = 0; l < CtxPerEngine; l++) begin
      if (long_frame[l]) begin
        tier[l] = 2'd2;
      end else if (over_share_i[view_i[l].port]) begin
        tier[l] = 2'd1;
      end else begin
        tier[l] = 2'd0;
      end
      rank[l] = {tier[l], !head_q[l], !started_q[l]};
    end
    for (int k = 0; k < NumRanks; k++) begin
      for (int l = 0; l < CtxPerEngine; l++) begin
        rank_mask[k][l] = rank[l] == RankW'(k);
      end
    end

    // both picks are made, with and without the context of the use cycle, and its last-step
    // flag only selects between them, to keep the use of the entry off the pick path
    ending = step_d.valid && step_d.last;
    {stay_valid, stay} = choose(free, rank_mask, ahead);
    {leave_valid, leave} = choose(free & ~in_use, rank_mask, ahead);
    next_valid = ending ? leave_valid : stay_valid;
    next = ending ? leave : stay;
  end

  // a frame is late from LateSteps steps on and once it has ended. the flag is set from the
  // state after this cycle's step, so that it is current when dispatch, which registers it
  // again, reads it
  logic [CtxPerEngine-1:0] late_d;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      if (step_d.valid && read_i.hit && in_use[l]) begin
        late_d[l] = cv.steps >= StepW'(LateSteps - 1);
      end else begin
        late_d[l] = started_q[l] && (loop_q[l].steps >= StepW'(LateSteps));
      end
      if (term_q[l] || (ending && in_use[l]) || (kill_i && (kill_ctx_i == LocalW'(l)))) begin
        late_d[l] = 1'b1;
      end
      if (alloc_valid_i && (alloc_ctx_i == LocalW'(l))) begin
        late_d[l] = 1'b0;
      end
    end
  end

  // first-class contexts in the key, read and use cycles of the next cycle, by port. they are
  // counted from the pick rather than from the stages, which saves a cycle of the lag that the
  // step share has through dispatch
  logic [CtxPerEngine-1:0]                  first_next;
  logic [    NumPorts-1:0][EngineSlotW-1:0] first_base;
  logic [    NumPorts-1:0]                  first_pick;
  logic [    NumPorts-1:0][EngineSlotW-1:0] first_q;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      first_next[l] = first_class[l] && !(step_d.valid && read_i.hit && in_use[l] &&
                                          (cv.steps == StepW'(YieldSteps - 1)));
    end
    for (int p = 0; p < NumPorts; p++) begin
      first_base[p] = '0;
      for (int l = 0; l < CtxPerEngine; l++) begin
        first_base[p] = first_base[p] + EngineSlotW'(
            ((pick_valid_q && (pick_q == LocalW'(l))) ||
             (key_i.valid && (key_i.ctx == LocalW'(l)))) &&
            first_class[l] && (view_i[l].port == PortW'(p)));
      end
      first_pick[p] = next_valid && first_next[next] && (view_i[next].port == PortW'(p));
    end
  end

  // the head match is one cycle old, to keep the sequence compare off the pick path. a frame
  // in the use cycle of its eighth step still shows seven steps, so the flag of that step is
  // taken in its read cycle and ranks the frame with the longer ones, which keeps its ninth
  // step from going ahead of the frames in their first eight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      eighth_q <= '0;
      first_q  <= '0;
    end else begin
      for (int l = 0; l < CtxPerEngine; l++) begin
        head_q[l] <= view_i[l].seq == head_seq_i[view_i[l].port];
        eighth_q[l] <= key_i.valid && (key_i.ctx == LocalW'(l)) &&
            (loop_q[l].steps == StepW'(YieldSteps - 1));
      end
      for (int p = 0; p < NumPorts; p++) begin
        first_q[p] <= first_base[p] + EngineSlotW'(first_pick[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q       <= '0;
      term_q       <= '0;
      started_q    <= '0;
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
      rr_q         <= '0;
      step_q       <= '0;
      late_q       <= '0;
    end else begin
      for (int l = 0; l < CtxPerEngine; l++) begin
        late_q[l] <= late_d[l];
      end
      pick_valid_q <= next_valid;
      pick_q       <= next;
      step_q       <= step_d;
      if (next_valid) begin
        rr_q <= (next == LocalW'(CtxPerEngine - 1)) ? '0 : next + 1'b1;
        started_q[next] <= 1'b1;
      end

      // loop-carried state of the step in the use cycle
      if (step_d.valid && read_i.hit) begin
        loop_q[uc].state  <= action.next_state;
        loop_q[uc].cursor <= cursor;
        loop_q[uc].pos0   <= PosW'(cursor) + PosW'(action.next_off0);
        loop_q[uc].pos1   <= PosW'(cursor) + PosW'(action.next_off1);
        loop_q[uc].steps  <= cv.steps + 1'b1;
        if (action.stack_en) begin
          loop_q[uc].depth[action.stack_id] <= depth + 1'b1;
        end
      end
      if (step_d.valid && step_d.last) begin
        term_q[uc] <= 1'b1;
      end
      if (kill_i) begin
        term_q[kill_ctx_i] <= 1'b1;
      end

      // a new frame, started from the global entry of the bank of its epoch
      if (alloc_valid_i) begin
        loop_q[alloc_ctx_i].state  <= init_i[alloc_bank_i].state;
        loop_q[alloc_ctx_i].cursor <= '0;
        loop_q[alloc_ctx_i].pos0   <= PosW'(init_i[alloc_bank_i].off0);
        loop_q[alloc_ctx_i].pos1   <= PosW'(init_i[alloc_bank_i].off1);
        loop_q[alloc_ctx_i].steps  <= '0;
        loop_q[alloc_ctx_i].depth  <= '0;
        loop_q[alloc_ctx_i].bank   <= alloc_bank_i;
        term_q[alloc_ctx_i]        <= 1'b0;
        started_q[alloc_ctx_i]     <= 1'b0;
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_o       = pick_q;
  assign loop_o       = loop_q;
  assign late_o       = late_q;
  assign first_o      = first_q;
  assign step_o       = step_q;

  `LGS_ASSERT_NEVER(PickInRead_A, pick_valid_q && key_i.valid && (pick_q == key_i.ctx), clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(PickInUse_A, pick_valid_q && read_i.valid && (pick_q == read_i.ctx), clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(AllocInUse_A, alloc_valid_i && step_d.valid && (alloc_ctx_i == uc), clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(BudgetOverrun_A, step_d.valid && (cv.steps >= StepW'(ParseBudget)), clk_i,
                    !rst_ni)

`ifndef SYNTHESIS
  logic [CtxPerEngine-1:0]                   open;
  logic [CtxPerEngine-1:0]                   outranks;
  logic [    NumPorts-1:0][CtxPerEngine-1:0] head_ready;
  logic [CtxPerEngine-1:0]                   stepping;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      stepping[l] = (next_valid && (next == LocalW'(l))) ||
          (pick_valid_q && (pick_q == LocalW'(l))) || (key_i.valid && (key_i.ctx == LocalW'(l)));
    end
    open = ending ? free & ~in_use : free;
    for (int l = 0; l < CtxPerEngine; l++) begin
      outranks[l] = open[l] && (rank[l] < rank[next]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int l = 0; l < CtxPerEngine; l++) begin
        head_ready[p][l] = view_i[l].ready && head_q[l] && (view_i[l].port == PortW'(p));
      end
    end
  end
`endif

  `LGS_ASSERT_NEVER(PickIdle_A, (open != '0) && !next_valid, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PickOutranked_A, next_valid && (outranks != '0), clk_i, !rst_ni)
  `LGS_ASSERT(StageCount_A, $countones(stepping) <= StepSlots, clk_i, !rst_ni)
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    `LGS_ASSERT(OneHead_A, $onehot0(head_ready[p]), clk_i, !rst_ni)
  end

endmodule
