`include "lgs_assert.svh"

module lgs_parse_arbiter
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic              [NumCtx-1:0]            done_i,
    input  logic              [NumCtx-1:0][PortW-1:0] port_i,
    input  logic              [NumCtx-1:0][ SeqW-1:0] seq_i,
    input  lgs_parse_result_t [NumCtx-1:0]            result_i,
    output logic              [NumCtx-1:0]            free_o,
    output logic                                      release_valid_o,
    output logic              [ PortW-1:0]            release_port_o,
    input  logic                                      ctrl_req_valid_i,
    input  lgs_ctrl_req_t                             ctrl_req_i,
    output logic                                      ctrl_req_ready_o,
    output lgs_slot_t                                 slot_o,
    output lgs_perr_evt_t                             perr_evt_o
);

  logic                                     live_q;
  logic          [NumPorts-1:0][  SeqW-1:0] next_seq_q;
  logic                                     sel_valid_q;
  logic          [    CtxW-1:0]             sel_ctx_q;
  logic          [   PortW-1:0]             sel_port_q;
  logic                                     ctrl_valid_q;
  lgs_ctrl_req_t                            ctrl_q;
  lgs_slot_t                                slot_d;
  lgs_slot_t                                slot_q;
  lgs_perr_evt_t                            perr_evt_d;
  lgs_perr_evt_t                            perr_evt_q;

  // releasable heads, one per port at most
  logic          [  NumCtx-1:0]             head;
  logic          [NumPorts-1:0]             port_ready;
  logic          [NumPorts-1:0][NumCtx-1:0] port_head;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      head[c] = done_i[c] && (seq_i[c] == next_seq_q[port_i[c]]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumCtx; c++) begin
        port_head[p][c] = head[c] && (port_i[c] == PortW'(p));
      end
      port_ready[p] = |port_head[p];
    end
  end

  // control slots first, then ports round-robin, never the port of the last cycle
  logic [NumPorts-1:0] port_req;
  logic [NumPorts-1:0] port_gnt;
  logic [   PortW-1:0] port_gnt_idx;
  logic                take_ctrl;
  logic                take_pkt;
  logic [    CtxW-1:0] pick_ctx;

  assign take_ctrl = live_q && ctrl_req_valid_i;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_req[p] = port_ready[p] && !take_ctrl && !(sel_valid_q && (sel_port_q == PortW'(p)));
    end
  end

  lgs_rr_arb #(
      .N(NumPorts)
  ) u_port_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (port_req),
      .advance_i(take_pkt),
      .gnt_o    (port_gnt),
      .gnt_idx_o(port_gnt_idx)
  );

  assign take_pkt = |port_req;

  always_comb begin
    pick_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      logic granted;
      granted = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        granted |= port_gnt[p] && port_head[p][c];
      end
      if (granted) pick_ctx = CtxW'(c);
    end
  end

  assign ctrl_req_ready_o = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      next_seq_q   <= '0;
      sel_valid_q  <= 1'b0;
      sel_ctx_q    <= '0;
      sel_port_q   <= '0;
      ctrl_valid_q <= 1'b0;
    end else begin
      live_q       <= 1'b1;
      sel_valid_q  <= take_pkt;
      sel_ctx_q    <= pick_ctx;
      sel_port_q   <= port_gnt_idx;
      ctrl_valid_q <= take_ctrl;
      if (take_pkt) begin
        next_seq_q[port_gnt_idx] <= next_seq_q[port_gnt_idx] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_ctrl) ctrl_q <= ctrl_req_i;
  end

  // output slot
  lgs_parse_result_t sel;

  always_comb begin
    sel        = result_i[sel_ctx_q];
    slot_d     = '0;
    perr_evt_d = '0;
    if (ctrl_valid_q) begin
      slot_d.meta.kind        = ctrl_q.scrub ? SlotScrub : SlotCtrl;
      slot_d.meta.ctrl.stage  = ctrl_q.stage;
      slot_d.meta.ctrl.op     = ctrl_q.op;
      slot_d.meta.ctrl.array  = ctrl_q.array;
      slot_d.meta.ctrl.clear  = ctrl_q.clear;
      slot_d.meta.ctrl.index  = ctrl_q.index;
      slot_d.meta.ctrl.status = StOk;
      for (int i = 0; i < CtrlOperandW / 32; i++) begin
        slot_d.phv.w[CtrlOperandW0+i] = ctrl_q.operand[32*i+:32];
      end
    end else if (sel_valid_q) begin
      slot_d.meta.kind        = sel.kind;
      slot_d.meta.epoch       = sel.epoch;
      slot_d.meta.port        = sel.port;
      slot_d.meta.hdr_valid   = sel.hdr_valid;
      slot_d.meta.perr        = sel.perr;
      slot_d.meta.payload_off = sel.payload_off;
      slot_d.meta.frame_len   = sel.frame_len;
      slot_d.meta.buf_ptr     = sel.buf_ptr;
      slot_d.meta.ts_ingress  = sel.ts_ingress;
      slot_d.meta.csum        = sel.csum;
      slot_d.phv              = sel.phv;
      perr_evt_d.valid        = sel.perr != PerrNone;
      perr_evt_d.perr         = sel.perr;
      perr_evt_d.policy       = sel.policy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q     <= '0;
      perr_evt_q <= '0;
    end else begin
      slot_q     <= slot_d;
      perr_evt_q <= perr_evt_d;
    end
  end

  assign slot_o     = slot_q;
  assign perr_evt_o = perr_evt_q;

  // the context is released when it is chosen, because its registers still hold the slot in
  // the next cycle, when the dispatcher can at the earliest write them again
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      free_o[c] = take_pkt && (pick_ctx == CtxW'(c));
    end
  end
  assign release_valid_o = take_pkt;
  assign release_port_o  = port_gnt_idx;

  // output order checks
  logic [NumPorts-1:0][SeqW-1:0] out_seq_q;
  logic [    SeqW-1:0]           sel_seq;
  logic                          out_pkt_q;
  logic [   PortW-1:0]           out_port_q;

  assign sel_seq = seq_i[sel_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_seq_q  <= '0;
      out_pkt_q  <= 1'b0;
      out_port_q <= '0;
    end else begin
      out_pkt_q  <= sel_valid_q;
      out_port_q <= sel.port;
      if (sel_valid_q) out_seq_q[sel.port] <= sel_seq + 1'b1;
    end
  end

  `LGS_ASSERT(SeqInOrder_A, sel_valid_q |-> sel_seq == out_seq_q[sel.port], clk_i, !rst_ni)
  `LGS_ASSERT(PickDone_A, take_pkt |-> done_i[pick_ctx], clk_i, !rst_ni)
  `LGS_ASSERT(SelPort_A, sel_valid_q |-> sel.port == sel_port_q, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PortTwice_A, sel_valid_q && out_pkt_q && (sel.port == out_port_q), clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(TwoSlots_A, sel_valid_q && ctrl_valid_q, clk_i, !rst_ni)

endmodule
