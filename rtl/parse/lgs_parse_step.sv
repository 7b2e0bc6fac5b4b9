`include "lgs_assert.svh"

module lgs_parse_step
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  lgs_parse_ctx_view_t [    CtxPerEngine-1:0]                       view_i,
    input  logic                [    CtxPerEngine-1:0]                       term_i,
    input  logic                [    CtxPerEngine-1:0][WindowBytes-1:0][7:0] window_i,
    output logic                [            KeyW-1:0]                       key_o,
    input  logic                [ParseTcamEntries-1:0]                       match_i,
    output logic                [ParseTcamEntries-1:0]                       match_o,
    input  logic                                                             hit_i,
    input  lgs_parse_action_t                                                action_i,
    output lgs_parse_wb_t                                                    wb_o,
    output lgs_parse_step_t                                                  step_o
);

  typedef struct packed {
    logic                        valid;
    logic [LocalW-1:0]           ctx;
    logic [KeyW-1:0]             key;
    logic [ParseTcamEntries-1:0] hits;
    logic                        trunc0;
    logic                        trunc1;
  } match_t;

  match_t                             match_d;
  match_t                             match_q;
  lgs_parse_step_t                    step_d;
  lgs_parse_step_t                    step_q;
  logic            [      LocalW-1:0] rr_q;

  // the context of the next key cycle is chosen one cycle ahead, to take the choice off the
  // window read. the context in the match stage takes part unless its step is its last
  logic            [CtxPerEngine-1:0] free;
  logic                               next_valid;
  logic            [      LocalW-1:0] next;
  logic                               pick_valid_q;
  logic            [      LocalW-1:0] pick_q;
  logic                               pick_valid;
  logic            [      LocalW-1:0] pick;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      free[l] = view_i[l].ready && !(pick_valid_q && (pick_q == LocalW'(l))) &&
          !(step_d.valid && step_d.last && (step_d.ctx == LocalW'(l)));
    end
    next_valid = |free;
    next       = '0;
    for (int i = CtxPerEngine - 1; i >= 0; i--) begin
      if (free[i]) next = LocalW'(i);
    end
    for (int i = CtxPerEngine - 1; i >= 0; i--) begin
      if (free[i] && (LocalW'(i) >= rr_q)) next = LocalW'(i);
    end
  end

  assign pick       = pick_q;
  assign pick_valid = pick_valid_q && view_i[pick_q].ready;

  // lookahead positions of every context, kept as sums by the context so that no adder
  // comes before the window shift
  logic [CtxPerEngine-1:0][PosW-1:0] pos0;
  logic [CtxPerEngine-1:0][PosW-1:0] pos1;
  logic [CtxPerEngine-1:0]           over0;
  logic [CtxPerEngine-1:0]           over1;
  logic [CtxPerEngine-1:0]           trunc0;
  logic [CtxPerEngine-1:0]           trunc1;

  always_comb begin
    for (int l = 0; l < CtxPerEngine; l++) begin
      pos0[l]   = view_i[l].pos0;
      pos1[l]   = view_i[l].pos1;
      over0[l]  = pos0[l] >= PosW'(view_i[l].limit);
      over1[l]  = pos1[l] >= PosW'(view_i[l].limit);
      trunc0[l] = (pos0[l] + PosW'(2)) > PosW'(view_i[l].limit);
      trunc1[l] = (pos1[l] + PosW'(2)) > PosW'(view_i[l].limit);
    end
  end

  // key stage: the two lookahead pieces of the chosen window, zero from the limit on
  logic [WindowBytes-1:0][7:0] pick_window;
  logic [            1:0][7:0] piece0;
  logic [            1:0][7:0] piece1;
  logic                        past0;
  logic                        past1;

  assign pick_window = window_i[pick];

  lgs_parse_shift #(
      .OUT_BYTES(2)
  ) u_piece0 (
      .window_i(pick_window),
      .pos_i   (pos0[pick][7:0]),
      .data_o  (piece0)
  );

  lgs_parse_shift #(
      .OUT_BYTES(2)
  ) u_piece1 (
      .window_i(pick_window),
      .pos_i   (pos1[pick][7:0]),
      .data_o  (piece1)
  );

  always_comb begin
    past0 = (pos0[pick] + PosW'(1)) >= PosW'(view_i[pick].limit);
    past1 = (pos1[pick] + PosW'(1)) >= PosW'(view_i[pick].limit);
    match_d.valid = pick_valid;
    match_d.ctx = pick;
    match_d.key = {
      view_i[pick].state,
      over0[pick] ? 8'h00 : piece0[0],
      past0 ? 8'h00 : piece0[1],
      over1[pick] ? 8'h00 : piece1[0],
      past1 ? 8'h00 : piece1[1]
    };
    match_d.hits = match_i;
    match_d.trunc0 = trunc0[pick];
    match_d.trunc1 = trunc1[pick];
  end

  assign key_o   = match_d.key;
  assign match_o = match_q.hits;

  // match stage: entry, next state and cursor. the error checks are left to the first extract
  // stage, which stops the context before its next step reaches this stage
  lgs_parse_action_t                    action;
  logic                [    LocalW-1:0] mc;
  // the lookahead offsets of the context were used in the key stage
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_parse_ctx_view_t                  cv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [    DepthW-1:0] depth;
  logic                [LookaheadW-1:0] lookahead;
  logic                [LookaheadW-1:0] field_bits;
  logic                [ LenFieldW-1:0] field;
  logic                [    ShiftW-1:0] scaled;
  logic                                 shift_over;
  logic                [        PosW:0] next_cursor;
  logic                                 budget;
  logic                [           7:0] addr_off;

  always_comb begin
    action = action_i;
    mc = match_q.ctx;
    cv = view_i[mc];
    depth = action.stack_en ? cv.depth[action.stack_id] : '0;
    lookahead = match_q.key[LookaheadW-1:0];
    field_bits = LookaheadW'((33'h1 << ({1'b0, action.len_width_m1} + 5'd1)) - 1'b1);
    field = LenFieldW'((lookahead >> action.len_pos) & field_bits);

    // the cursor adder is 11 bits wide, a scaled field beyond that is past the window anyway
    scaled = action.shift_len ? ShiftW'(field) << action.len_scale : '0;
    shift_over = |scaled[ShiftW-1:PosW];
    next_cursor = (PosW + 1)'(cv.cursor) + (PosW + 1)'(scaled[PosW-1:0]) +
        (PosW + 1)'(action.shift);
    budget = !action.accept && (cv.steps == StepW'(ParseBudget - 1));

    step_d = '0;
    step_d.valid = match_q.valid && !term_i[mc];
    step_d.ctx = mc;
    if (!hit_i) begin
      step_d.perr = PerrMiss;
    end else if (budget) begin
      step_d.perr = PerrBudget;
    end else begin
      step_d.perr = PerrNone;
    end
    step_d.last = !hit_i || action.accept || budget;
    step_d.state = cv.state;
    step_d.cursor = cv.cursor;
    step_d.next_cursor = next_cursor;
    step_d.shift_over = shift_over;
    step_d.limit = cv.limit;
    step_d.trunc0 = match_q.trunc0;
    step_d.trunc1 = match_q.trunc1;
    step_d.field = field;
    step_d.frame_len = cv.frame_len;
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

    // context writes
    wb_o.valid      = step_d.valid;
    wb_o.ctx        = mc;
    wb_o.hit        = hit_i;
    wb_o.last       = step_d.last;
    wb_o.state      = action.next_state;
    wb_o.cursor     = CursorW'(next_cursor);
    wb_o.pos0       = PosW'(wb_o.cursor) + PosW'(action.next_off0);
    wb_o.pos1       = PosW'(wb_o.cursor) + PosW'(action.next_off1);
    wb_o.stack_en   = action.stack_en;
    wb_o.stack_id   = action.stack_id;
    wb_o.depth      = depth + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q      <= '0;
      step_q       <= '0;
      rr_q         <= '0;
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else begin
      match_q      <= match_d;
      step_q       <= step_d;
      pick_valid_q <= next_valid;
      pick_q       <= next;
      if (next_valid) begin
        rr_q <= (next == LocalW'(CtxPerEngine - 1)) ? '0 : next + 1'b1;
      end
    end
  end

  assign step_o = step_q;

  `LGS_ASSERT_NEVER(PickNotReady_A, pick_valid && !view_i[pick].ready, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PickInMatch_A, pick_valid && match_q.valid && (pick == match_q.ctx), clk_i,
                    !rst_ni)

endmodule
