module lgs_parse_finish_prop
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter bit STRENGTHEN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              [CtxPerEngine-1:0]            finish_i,
    input logic              [CtxPerEngine-1:0][PortW-1:0] frame_port_i,
    input logic              [CtxPerEngine-1:0][ SeqW-1:0] frame_seq_i,
    input lgs_parse_result_t [CtxPerEngine-1:0]            frame_result_i,
    input lgs_parse_result_t                               track_result_i,
    input logic                                            take_i,
    input logic              [      LocalW-1:0]            track_ctx_i
);

  // contexts: a context finishes with any frame whose port and sequence number no other
  // finished frame and no offer holds, keeps them until it is freed and is idle for at least
  // the cycle after its free. the tracked context keeps its result from its second finished
  // cycle on, and the others may change theirs in every cycle
  logic              [CtxPerEngine-1:0]            done_q;
  logic              [CtxPerEngine-1:0]            done_prev_q;
  logic              [CtxPerEngine-1:0][PortW-1:0] port_q;
  logic              [CtxPerEngine-1:0][ SeqW-1:0] seq_q;
  lgs_parse_result_t                               track_result_q;
  logic              [      LocalW-1:0]            track_q;
  logic              [CtxPerEngine-1:0]            track;

  logic              [CtxPerEngine-1:0][PortW-1:0] port;
  logic              [CtxPerEngine-1:0][ SeqW-1:0] seq;
  lgs_parse_result_t [CtxPerEngine-1:0]            result;
  logic              [CtxPerEngine-1:0]            start;

  // order leaf: it takes an offer that it saw in the cycle before, never in two cycles in a row
  lgs_parse_offer_t                                offer;
  lgs_parse_result_t                               result_out;
  logic              [CtxPerEngine-1:0]            free;
  lgs_parse_offer_t                                offer_q;
  logic                                            taken_q;
  logic                                            taken;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q <= track_ctx_i;
    end
  end

  always_comb begin
    track = CtxPerEngine'(1) << track_q;
    taken = take_i && offer_q.valid && !taken_q;
    for (int c = 0; c < CtxPerEngine; c++) begin
      start[c]  = finish_i[c] && !done_q[c];
      port[c]   = done_q[c] ? port_q[c] : frame_port_i[c];
      seq[c]    = done_q[c] ? seq_q[c] : frame_seq_i[c];
      result[c] = track[c] && done_q[c] && done_prev_q[c] ? track_result_q : frame_result_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= '0;
      done_prev_q <= '0;
      port_q      <= '0;
      seq_q       <= '0;
      offer_q     <= '0;
      taken_q     <= 1'b0;
    end else begin
      done_prev_q <= done_q;
      offer_q     <= offer;
      taken_q     <= taken;
      for (int c = 0; c < CtxPerEngine; c++) begin
        if (free[c]) begin
          done_q[c] <= 1'b0;
        end else if (start[c]) begin
          done_q[c] <= 1'b1;
          port_q[c] <= frame_port_i[c];
          seq_q[c]  <= frame_seq_i[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_q[track_q] && !done_prev_q[track_q]) begin
      track_result_q <= track_result_i;
    end
  end

  lgs_parse_finish u_finish (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .done_i  (done_q),
      .port_i  (port),
      .seq_i   (seq),
      .result_i(result),
      .taken_i (taken),
      .offer_o (offer),
      .result_o(result_out),
      .free_o  (free)
  );

  lgs_parse_finish_sva #(
      .CHECK_INPUTS(1'b0)
  ) u_sva (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .done_i      (done_q),
      .port_i      (port),
      .seq_i       (seq),
      .ctx_result_i(result),
      .taken_i     (taken),
      .offer_i     (offer),
      .result_i    (result_out),
      .free_i      (free),
      .track_i     (track)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // a frame that starts names a port and sequence number that is not in flight here
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < CtxPerEngine; c++) begin
        if (start[c] && !free[c]) begin
          assume (!(offer.valid && frame_port_i[c] == offer.port && frame_seq_i[c] == offer.seq));
          for (int d = 0; d < CtxPerEngine; d++) begin
            if (d != c) begin
              assume (!(done_q[d] && port_q[d] == frame_port_i[c] && seq_q[d] == frame_seq_i[c]));
              assume (!(start[d] && !free[d] && frame_port_i[d] == frame_port_i[c] &&
                        frame_seq_i[d] == frame_seq_i[c]));
            end
          end
        end
      end
    end
  end

  // the frames in the contexts stay distinct, and a context is marked as offered by the
  // checker only from its offer to its free in the next cycle. the inductions need both
  always_comb begin
    if (rst_ni && STRENGTHEN) begin
      assert ((u_sva.offered_q & ~done_q) == '0);
      assert (u_sva.offered_q == u_sva.offered_now_q);
      for (int c = 0; c < CtxPerEngine; c++) begin
        for (int d = c + 1; d < CtxPerEngine; d++) begin
          assert (!(done_q[c] && done_q[d] && port_q[c] == port_q[d] && seq_q[c] == seq_q[d]));
        end
      end
    end
  end

  // a context reused after its free, an offer held while the store is busy, and a waiting
  // context passed over by every other one
  logic [CtxPerEngine-1:0][1:0] offers_q;
  logic [             2:0]      held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offers_q <= '0;
      held_q   <= '0;
    end else begin
      for (int c = 0; c < CtxPerEngine; c++) begin
        if (u_sva.new_offer && u_sva.match[c] && offers_q[c] != 2'd3) begin
          offers_q[c] <= offers_q[c] + 1'b1;
        end
      end
      if (!u_sva.snap_valid_q || taken) begin
        held_q <= '0;
      end else if (held_q != 3'd7) begin
        held_q <= held_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      Reused_C : cover (offers_q[track_q] == 2'd2 && u_sva.snap_valid_q && taken);
      Held_C : cover (held_q == 3'd3 && taken);
      Passed_C :
      cover (u_sva.passes_q[track_q] == LocalCountW'(CtxPerEngine - 1) && u_sva.new_offer &&
             u_sva.match[track_q]);
    end
  end

endmodule
