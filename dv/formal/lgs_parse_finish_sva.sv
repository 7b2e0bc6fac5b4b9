module lgs_parse_finish_sva
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter  bit          CHECK_INPUTS = 1'b1,
    localparam int unsigned PassW        = $clog2(CtxPerEngine + 1)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic              [CtxPerEngine-1:0]            done_i,
    input logic              [CtxPerEngine-1:0][PortW-1:0] port_i,
    input logic              [CtxPerEngine-1:0][ SeqW-1:0] seq_i,
    input lgs_parse_result_t [CtxPerEngine-1:0]            ctx_result_i,
    input logic                                            taken_i,
    input lgs_parse_offer_t                                offer_i,
    input lgs_parse_result_t                               result_i,
    input logic              [CtxPerEngine-1:0]            free_i,
    input logic              [CtxPerEngine-1:0]            track_i
);

  // the previous cycle at the ports
  logic              [CtxPerEngine-1:0]            done_q;
  logic              [CtxPerEngine-1:0]            free_q;
  logic              [CtxPerEngine-1:0][PortW-1:0] port_q;
  logic              [CtxPerEngine-1:0][ SeqW-1:0] seq_q;
  lgs_parse_offer_t                                offer_q;
  logic                                            taken_q;

  // a new offer is loaded when the register was empty or its offer was taken, and it names
  // the context that finished with its port and sequence number
  logic                                            new_offer;
  logic              [CtxPerEngine-1:0]            match;
  logic              [CtxPerEngine-1:0]            waiting;

  // per context: offered in its current finish, and offers of other contexts while it waited
  logic              [CtxPerEngine-1:0]            offered_q;
  logic              [CtxPerEngine-1:0]            offered_now_q;
  logic              [CtxPerEngine-1:0]            waiting_q;
  logic              [CtxPerEngine-1:0][PassW-1:0] passes_q;

  // result of the offer held, taken from its context in the cycle of the offer
  lgs_parse_result_t                               snap_q;
  logic                                            snap_valid_q;

  always_comb begin
    new_offer = offer_i.valid && (!offer_q.valid || taken_q);
    for (int c = 0; c < CtxPerEngine; c++) begin
      match[c]   = done_q[c] && done_i[c] && port_i[c] == offer_i.port && seq_i[c] == offer_i.seq;
      waiting[c] = done_i[c] && !offered_q[c] && !(new_offer && match[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= '0;
      free_q        <= '0;
      port_q        <= '0;
      seq_q         <= '0;
      offer_q       <= '0;
      taken_q       <= 1'b0;
      offered_q     <= '0;
      offered_now_q <= '0;
      waiting_q     <= '0;
      passes_q      <= '0;
      snap_valid_q  <= 1'b0;
    end else begin
      done_q        <= done_i;
      free_q        <= free_i;
      port_q        <= port_i;
      seq_q         <= seq_i;
      offer_q       <= offer_i;
      taken_q       <= taken_i;
      offered_now_q <= new_offer ? match : '0;
      waiting_q     <= waiting;
      for (int c = 0; c < CtxPerEngine; c++) begin
        if (free_i[c]) begin
          offered_q[c] <= 1'b0;
        end else if (new_offer && match[c]) begin
          offered_q[c] <= 1'b1;
        end
        if (!waiting[c]) begin
          passes_q[c] <= '0;
        end else if (new_offer && waiting_q[c] && passes_q[c] != PassW'(CtxPerEngine)) begin
          passes_q[c] <= passes_q[c] + 1'b1;
        end
      end
      if (new_offer) begin
        snap_valid_q <= |(match & track_i);
      end else if (taken_i) begin
        snap_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_offer) begin
      for (int c = 0; c < CtxPerEngine; c++) begin
        if (match[c]) begin
          snap_q <= ctx_result_i[c];
        end
      end
    end
  end

  // leaf checks
  logic hold_ok;
  logic offer_done_ok;
  logic offer_once_ok;
  logic prompt_ok;
  logic fair_ok;
  logic free_ok;
  logic free_late_ok;
  logic result_ok;

  always_comb begin
    hold_ok = !offer_q.valid || taken_q || offer_i == offer_q;
    offer_done_ok = !new_offer || |match;
    offer_once_ok = !new_offer || (match & offered_q) == '0;
    prompt_ok = !((!offer_q.valid || taken_q) && |waiting_q) || offer_i.valid;
    fair_ok = 1'b1;
    for (int c = 0; c < CtxPerEngine; c++) begin
      fair_ok = fair_ok && passes_q[c] < PassW'(CtxPerEngine);
    end
    free_ok = (free_i & ~(offered_q & done_i)) == '0;
    free_late_ok = (offered_now_q & ~free_i) == '0;
    result_ok = !snap_valid_q || result_i == snap_q;
  end

  // input checks: a finished context keeps its frame and, from its second cycle, its result
  // until it is freed, and the order leaf takes only an offer it saw in the cycle before
  logic              [CtxPerEngine-1:0] rise;
  logic                                 done_hold_ok;
  logic                                 frame_hold_ok;
  logic                                 unique_ok;
  logic                                 taken_ok;
  logic                                 result_stable_ok;
  lgs_parse_result_t [CtxPerEngine-1:0] ctx_result_q;
  logic              [CtxPerEngine-1:0] done_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q2 <= '0;
    end else begin
      done_q2 <= done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_result_q <= ctx_result_i;
  end

  always_comb begin
    rise = done_i & ~done_q;
    done_hold_ok = (done_q & ~done_i & ~free_q) == '0 && (free_q & done_i) == '0;
    frame_hold_ok = 1'b1;
    unique_ok = 1'b1;
    result_stable_ok = 1'b1;
    for (int c = 0; c < CtxPerEngine; c++) begin
      frame_hold_ok = frame_hold_ok &&
          (!(done_q[c] && done_i[c]) || (port_i[c] == port_q[c] && seq_i[c] == seq_q[c]));
      result_stable_ok = result_stable_ok && (!(track_i[c] && done_q2[c] && done_q[c] &&
                                                done_i[c]) || ctx_result_i[c] == ctx_result_q[c]);
      unique_ok = unique_ok && (!(rise[c] && offer_i.valid && port_i[c] == offer_i.port &&
                                  seq_i[c] == offer_i.seq));
      for (int d = c + 1; d < CtxPerEngine; d++) begin
        unique_ok = unique_ok && !(done_i[c] && done_i[d] && port_i[c] == port_i[d] &&
                                   seq_i[c] == seq_i[d]);
      end
    end
    taken_ok = !taken_i || (offer_q.valid && !taken_q);
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  if (CHECK_INPUTS) begin : g_inputs
    FinishDoneHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) done_hold_ok)
    else $error("%m: FinishDoneHeld_A");

    FinishFrameHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) frame_hold_ok)
    else $error("%m: FinishFrameHeld_A");

    FinishResultStable_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) result_stable_ok)
    else $error("%m: FinishResultStable_A");

    FinishFrameUnique_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) unique_ok)
    else $error("%m: FinishFrameUnique_A");

    FinishTakenHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) taken_ok)
    else $error("%m: FinishTakenHeld_A");
  end

  // offers
  FinishOfferHold_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) hold_ok)
  else $error("%m: FinishOfferHold_A");

  FinishOfferDone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) offer_done_ok)
  else $error("%m: FinishOfferDone_A");

  FinishOfferOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) offer_once_ok)
  else $error("%m: FinishOfferOnce_A");

  FinishOfferPrompt_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) prompt_ok)
  else $error("%m: FinishOfferPrompt_A");

  FinishOfferFair_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) fair_ok)
  else $error("%m: FinishOfferFair_A");

  // frees and the result
  FinishFreeCaptured_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) free_ok)
  else $error("%m: FinishFreeCaptured_A");

  FinishFreeLate_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) free_late_ok)
  else $error("%m: FinishFreeLate_A");

  FinishResult_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) result_ok)
  else $error("%m: FinishResult_A");

endmodule
