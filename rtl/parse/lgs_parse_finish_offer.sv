`include "lgs_assert.svh"

module lgs_parse_finish_offer
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic             [CtxPerEngine-1:0]            done_i,
    input  logic             [CtxPerEngine-1:0][PortW-1:0] port_i,
    input  logic             [CtxPerEngine-1:0][ SeqW-1:0] seq_i,
    input  logic                                           taken_i,
    output lgs_parse_offer_t                               offer_o,
    output logic             [CtxPerEngine-1:0]            capture_o,
    output logic             [CtxPerEngine-1:0]            free_o
);

  lgs_parse_offer_t                    offer_q;
  logic             [CtxPerEngine-1:0] capture_q;
  logic             [CtxPerEngine-1:0] claimed_q;
  logic             [CtxPerEngine-1:0] free_q;

  // next finished context
  logic                                open;
  logic             [CtxPerEngine-1:0] pending;
  logic             [CtxPerEngine-1:0] pick;
  logic             [      LocalW-1:0] pick_idx;
  logic                                load;

  assign open    = !offer_q.valid || taken_i;
  assign pending = open ? (done_i & ~claimed_q) : '0;
  assign load    = pending != '0;

  lgs_rr_arb #(
      .N(CtxPerEngine)
  ) u_ctx_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pending),
      .advance_i(load),
      .gnt_o    (pick),
      .gnt_idx_o(pick_idx)
  );

  // a context stays claimed through its free pulse, because its done flag is cleared only
  // at the end of that pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q   <= '0;
      capture_q <= '0;
      claimed_q <= '0;
      free_q    <= '0;
    end else begin
      if (open) begin
        offer_q.valid <= load;
      end
      if (load) begin
        offer_q.port <= port_i[pick_idx];
        offer_q.seq  <= seq_i[pick_idx];
      end
      capture_q <= pick;
      claimed_q <= (claimed_q | pick) & ~free_q;
      free_q    <= capture_q;
    end
  end

  assign offer_o   = offer_q;
  assign capture_o = capture_q;
  assign free_o    = free_q;

  `LGS_ASSERT_NEVER(TakenEarly_A, taken_i && (!offer_q.valid || capture_q != '0), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(FreeNotDone_A, (free_q & ~done_i) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ClaimedIdle_A, (claimed_q & ~done_i) != '0, clk_i, !rst_ni)
  `LGS_ASSERT(OneCapture_A, $onehot0(capture_q), clk_i, !rst_ni)

endmodule
