`include "lgs_assert.svh"

module lgs_parse_arbiter_meta
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           out_valid_i,
    input  logic            [   PortW-1:0] out_port_i,
    input  logic                           ctrl_valid_i,
    input  logic                           ctrl_scrub_i,
    input  lgs_ctrl_slot_t                 ctrl_i,
    input  lgs_parse_info_t [NumPorts-1:0] info_i,
    output lgs_meta_t                      meta_o,
    output lgs_perr_evt_t                  perr_evt_o
);

  lgs_meta_t                      meta_d;
  lgs_meta_t                      meta_q;
  lgs_perr_evt_t                  perr_evt_d;
  lgs_perr_evt_t                  perr_evt_q;
  lgs_parse_info_t                sel;
  logic            [NumPorts-1:0] port_sel;

  // released entry, by an and-or over the decoded port
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_sel[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
  end

  always_comb begin
    sel = '0;
    for (int p = 0; p < NumPorts; p++) begin
      sel |= info_i[p] & {$bits(lgs_parse_info_t) {port_sel[p]}};
    end
  end

  // slot metadata
  always_comb begin
    meta_d     = '0;
    perr_evt_d = '0;
    if (ctrl_valid_i) begin
      meta_d.kind = ctrl_scrub_i ? SlotScrub : SlotCtrl;
      meta_d.ctrl = ctrl_i;
    end else if (out_valid_i) begin
      meta_d.kind        = sel.kind;
      meta_d.epoch       = sel.epoch;
      meta_d.port        = sel.port;
      meta_d.hdr_valid   = sel.hdr_valid;
      meta_d.perr        = sel.perr;
      meta_d.payload_off = sel.payload_off;
      meta_d.frame_len   = sel.frame_len;
      meta_d.buf_ptr     = sel.buf_ptr;
      meta_d.ts_ingress  = sel.ts_ingress;
      meta_d.csum        = sel.csum;
      perr_evt_d.valid   = sel.perr != PerrNone;
      perr_evt_d.perr    = sel.perr;
      perr_evt_d.policy  = sel.policy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q     <= '0;
      perr_evt_q <= '0;
    end else begin
      meta_q     <= meta_d;
      perr_evt_q <= perr_evt_d;
    end
  end

  assign meta_o     = meta_q;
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
