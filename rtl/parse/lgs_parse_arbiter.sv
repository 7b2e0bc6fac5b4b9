`include "lgs_assert.svh"

module lgs_parse_arbiter
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             out_valid_i,
    input  logic              [   PortW-1:0] out_port_i,
    input  logic                             ctrl_valid_i,
    input  lgs_ctrl_req_t                    ctrl_i,
    input  lgs_parse_result_t [NumPorts-1:0] rdata_i,
    output lgs_slot_t                        slot_o,
    output lgs_perr_evt_t                    perr_evt_o
);

  lgs_slot_t                        slot_d;
  lgs_slot_t                        slot_q;
  lgs_perr_evt_t                    perr_evt_d;
  lgs_perr_evt_t                    perr_evt_q;
  lgs_parse_result_t                sel;

  // released entry, selected by an and-or over the decoded port, which takes far fewer
  // cells than an indexed read of the wide entry
  logic              [NumPorts-1:0] port_sel;

  always_comb begin
    sel = '0;
    for (int p = 0; p < NumPorts; p++) begin
      port_sel[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
      sel |= rdata_i[p] & {$bits(lgs_parse_result_t) {port_sel[p]}};
    end
  end

  // output slot
  always_comb begin
    slot_d     = '0;
    perr_evt_d = '0;
    if (ctrl_valid_i) begin
      slot_d.meta.kind        = ctrl_i.scrub ? SlotScrub : SlotCtrl;
      slot_d.meta.ctrl.stage  = ctrl_i.stage;
      slot_d.meta.ctrl.op     = ctrl_i.op;
      slot_d.meta.ctrl.array  = ctrl_i.array;
      slot_d.meta.ctrl.clear  = ctrl_i.clear;
      slot_d.meta.ctrl.index  = ctrl_i.index;
      slot_d.meta.ctrl.status = StOk;
      for (int i = 0; i < CtrlOperandW / 32; i++) begin
        slot_d.phv.w[CtrlOperandW0+i] = ctrl_i.operand[32*i+:32];
      end
    end else if (out_valid_i) begin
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

  // per-port order, checked on the ingress stamps, which dispatch takes from the time of the
  // pop and which therefore rise in admission order. they are compared modulo the counter width
  logic [NumPorts-1:0]            seen_q;
  logic [NumPorts-1:0][TimeW-1:0] last_ts_q;
  logic                           out_pkt_q;
  logic [   PortW-1:0]            out_port_q;
  logic [   TimeW-1:0]            ts_ahead;

  assign ts_ahead = sel.ts_ingress - last_ts_q[out_port_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q     <= '0;
      last_ts_q  <= '0;
      out_pkt_q  <= 1'b0;
      out_port_q <= '0;
    end else begin
      out_pkt_q  <= out_valid_i;
      out_port_q <= out_port_i;
      if (out_valid_i) begin
        seen_q[out_port_i]    <= 1'b1;
        last_ts_q[out_port_i] <= sel.ts_ingress;
      end
    end
  end

  `LGS_ASSERT(TimeInOrder_A,
              out_valid_i && seen_q[out_port_i] |-> (ts_ahead != '0) && !ts_ahead[TimeW-1], clk_i,
              !rst_ni)
  `LGS_ASSERT(SelPort_A, out_valid_i |-> sel.port == out_port_i, clk_i, !rst_ni)
  `LGS_ASSERT(SelFrame_A, out_valid_i |-> sel.kind inside {SlotPkt, SlotDrop, SlotPunt}, clk_i,
              !rst_ni)
  `LGS_ASSERT_NEVER(PortTwice_A, out_valid_i && out_pkt_q && (out_port_i == out_port_q), clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(TwoSlots_A, out_valid_i && ctrl_valid_i, clk_i, !rst_ni)

endmodule
