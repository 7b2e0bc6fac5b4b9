`include "lgs_assert.svh"

module lgs_parse_dispatch
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                                                             enable_i,
    input  lgs_frame_desc_t  [  NumPorts-1:0]                                desc_i,
    input  logic             [  NumPorts-1:0]                                desc_valid_i,
    output logic             [  NumPorts-1:0]                                desc_pop_o,
    input  logic             [  NumPorts-1:0]                                credit_return_i,
    input  logic                                                             epoch_i,
    input  logic             [     TimeW-1:0]                                time_i,
    input  logic             [           1:0][NumPorts-1:0][     ShareW-1:0] share_i,
    input  logic             [    NumCtx-1:0]                                ctx_active_i,
    input  logic             [    NumCtx-1:0]                                ctx_done_i,
    input  logic             [    NumCtx-1:0]                                ctx_late_i,
    input  logic             [    NumCtx-1:0][   PortW-1:0]                  ctx_port_i,
    input  logic                                                             release_valid_i,
    input  logic             [     PortW-1:0]                                release_port_i,
    input  logic             [NumEngines-1:0][NumPorts-1:0][EngineSlotW-1:0] first_i,
    output logic             [  NumPorts-1:0]                                over_share_o,
    output logic                                                             admit_valid_o,
    output logic             [   EngineW-1:0]                                admit_engine_o,
    output logic             [    LocalW-1:0]                                admit_local_o,
    output logic             [      TagW-1:0]                                admit_tag_o,
    output lgs_parse_admit_t                                                 admit_o,
    output logic                                                             admit_bank_o
);

  localparam int unsigned Credits = lgs_lane_credits(NUM_STAGES);

  logic [NumPorts-1:0][  CreditW-1:0] credit_q;
  logic [NumPorts-1:0][CtxCountW-1:0] in_use_q;
  logic [NumPorts-1:0][InFlightW-1:0] in_flight_q;
  logic [NumPorts-1:0][     SeqW-1:0] seq_q;

  // The descriptors come straight from the head register of each input port and are
  // decided on as they arrive, together with enable_i. A popped descriptor is still seen in
  // the cycle after the admission, while the port loads its next head, so the port sits out
  // that cycle. The epoch stays registered, so an admission carries the epoch of two cycles
  // before it. Nothing is admitted in the first cycle after reset, before the context counts
  // below have been taken once.
  logic                               epoch_q;
  logic                               counted_q;
  logic [NumPorts-1:0]                recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= 1'b0;
      counted_q <= 1'b0;
    end else begin
      epoch_q   <= epoch_i;
      counted_q <= 1'b1;
    end
  end

  // registered admission, stamped with the cycle of the pop
  logic                            admit_valid_q;
  logic             [ EngineW-1:0] admit_engine_q;
  logic             [  LocalW-1:0] admit_local_q;
  logic             [    CtxW-1:0] admit_flat_q;
  lgs_parse_admit_t                admit_q;
  logic             [NumPorts-1:0] pop_q;

  // engine choice: the fewest contexts started or waiting to start, among engines with a free
  // context and fewer than two per step slot. a frame that has taken LateSteps steps or has
  // ended is not counted, because it gives up its step slot within two more steps.
  // a tie goes to the engine that holds fewer contexts, then to the lower engine, so that long
  // frames spread out and every engine has one to take its spare steps
  localparam int unsigned PlaceKeyW = 1 + LoadW + LocalCountW;

  logic [    NumCtx-1:0]                  active_q;
  logic                                   prior_valid_q;
  logic [      CtxW-1:0]                  prior_flat_q;
  logic [NumEngines-1:0][LocalCountW-1:0] load_d;
  logic [NumEngines-1:0][LocalCountW-1:0] load_q;
  logic [NumEngines-1:0][LocalCountW-1:0] held_d;
  logic [NumEngines-1:0][LocalCountW-1:0] held_q;
  logic [    NumCtx-1:0]                  taken_ctx;
  logic [NumEngines-1:0][      LoadW-1:0] engine_load;
  logic [NumEngines-1:0][LocalCountW-1:0] engine_held;
  logic [NumEngines-1:0]                  engine_ok;
  logic [NumEngines-1:0][  PlaceKeyW-1:0] tree_load;
  logic [NumEngines-1:0][    EngineW-1:0] tree_idx;
  logic [   EngineW-1:0]                  engine_pick;
  logic [    LocalW-1:0]                  local_pick;
  logic                                   ctx_ok;

  // the counts are taken from the context flags a cycle ahead and registered, to keep the
  // context outputs and the counting off the admission path. a context is active in the flags
  // two cycles after its admission is decided, so the admission in flight in the counting
  // cycle is counted there and the one in flight in the choosing cycle is added at the choice
  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      load_d[e] = LocalCountW'(admit_valid_q && (admit_engine_q == EngineW'(e)));
      held_d[e] = load_d[e];
      for (int l = 0; l < CtxPerEngine; l++) begin
        load_d[e] = load_d[e] + LocalCountW'(ctx_active_i[e*CtxPerEngine+l] &&
                                             !ctx_done_i[e*CtxPerEngine+l] &&
                                             !ctx_late_i[e*CtxPerEngine+l]);
        held_d[e] = held_d[e] + LocalCountW'(ctx_active_i[e*CtxPerEngine+l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= '0;
      prior_valid_q <= 1'b0;
      prior_flat_q  <= '0;
      load_q        <= '0;
      held_q        <= '0;
    end else begin
      active_q      <= ctx_active_i;
      prior_valid_q <= admit_valid_q;
      prior_flat_q  <= admit_flat_q;
      load_q        <= load_d;
      held_q        <= held_d;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      taken_ctx[c] = active_q[c] || (admit_valid_q && (admit_flat_q == CtxW'(c))) ||
          (prior_valid_q && (prior_flat_q == CtxW'(c)));
    end
    for (int e = 0; e < NumEngines; e++) begin
      logic [LocalCountW-1:0] count;
      logic                   fresh;
      fresh = admit_valid_q && (admit_engine_q == EngineW'(e));
      count = load_q[e] + LocalCountW'(fresh);
      engine_held[e] = held_q[e] + LocalCountW'(fresh);
      engine_load[e] = (count > LocalCountW'(EngineLoadMax)) ? LoadW'(EngineLoadMax) : LoadW'(count);
      engine_ok[e] = (engine_held[e] < LocalCountW'(CtxPerEngine)) &&
          (count < LocalCountW'(EngineLoadMax));
    end

    // minimum tree, an engine that cannot take a frame is last
    for (int e = 0; e < NumEngines; e++) begin
      tree_load[e] = engine_ok[e] ? {1'b0, engine_load[e], engine_held[e]} :
          {1'b1, (PlaceKeyW - 1)'(0)};
      tree_idx[e] = EngineW'(e);
    end
    for (int width = NumEngines; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        if (tree_load[2*i+1] < tree_load[2*i]) begin
          tree_load[i] = tree_load[2*i+1];
          tree_idx[i]  = tree_idx[2*i+1];
        end else begin
          tree_load[i] = tree_load[2*i];
          tree_idx[i]  = tree_idx[2*i];
        end
      end
    end
    engine_pick = tree_idx[0];
    ctx_ok      = !tree_load[0][PlaceKeyW-1];
    local_pick  = '0;
    for (int l = CtxPerEngine - 1; l >= 0; l--) begin
      if (!taken_ctx[int'(engine_pick)*CtxPerEngine+l]) local_pick = LocalW'(l);
    end
  end

  logic [NumPorts-1:0] taken;
  logic [NumPorts-1:0] released;

  // contexts held by each port, counted one cycle late. the admission itself is counted from
  // the cycle after it, which the port sits out, so the count is whole when the port is next
  // eligible
  logic [NumPorts-1:0][CtxCountW-1:0] held;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      held[p] = CtxCountW'(admit_valid_q && (admit_q.port == PortW'(p)));
      for (int c = 0; c < NumCtx; c++) begin
        held[p] = held[p] + CtxCountW'(ctx_active_i[c] && (ctx_port_i[c] == PortW'(p)));
      end
    end
  end

  // step share
  logic [NumPorts-1:0][SlotCountW-1:0] first_count;
  logic [NumPorts-1:0]                 over_share_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      first_count[p] = '0;
      for (int e = 0; e < NumEngines; e++) begin
        first_count[p] = first_count[p] + SlotCountW'(first_i[e][p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q     <= '0;
      over_share_q <= '0;
    end else begin
      in_use_q <= held;
      for (int p = 0; p < NumPorts; p++) begin
        over_share_q[p] <= first_count[p] >= SlotCountW'(PortStepShare);
      end
    end
  end

  assign over_share_o = over_share_q;

  // port choice, under the shares of the epoch that the admission is stamped with
  logic [NumPorts-1:0] eligible;
  logic [NumPorts-1:0] grant;
  logic [   PortW-1:0] grant_idx;
  logic                admit;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      eligible[p] = counted_q && enable_i && desc_valid_i[p] && (credit_q[p] != '0) &&
                    (in_flight_q[p] < InFlightW'(ReorderDepth)) &&
                    (in_use_q[p] < CtxCountW'(share_i[epoch_q][p])) && !recent_q[p];
    end
  end

  lgs_rr_arb #(
      .N(NumPorts)
  ) u_port_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(admit),
      .gnt_o    (grant),
      .gnt_idx_o(grant_idx)
  );

  // the port is chosen beside the engine, not after it, to keep the engine choice off the port
  // arbiter
  assign admit = ctx_ok && (eligible != '0);

  // per-port counters
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      taken[p]    = admit && grant[p];
      released[p] = release_valid_i && (release_port_i == PortW'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        credit_q[p] <= CreditW'(Credits);
      end
      in_flight_q    <= '0;
      seq_q          <= '0;
      recent_q       <= '0;
      pop_q          <= '0;
      admit_valid_q  <= 1'b0;
      admit_engine_q <= '0;
      admit_local_q  <= '0;
      admit_flat_q   <= '0;
      admit_q        <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        credit_q[p] <= credit_q[p] - CreditW'(taken[p]) + CreditW'(credit_return_i[p]);
        in_flight_q[p] <= in_flight_q[p] + InFlightW'(taken[p]) - InFlightW'(released[p]);
        if (taken[p]) seq_q[p] <= seq_q[p] + 1'b1;
      end
      recent_q           <= taken;
      pop_q              <= taken;
      admit_valid_q      <= admit;
      admit_engine_q     <= engine_pick;
      admit_local_q      <= local_pick;
      admit_flat_q       <= CtxW'(int'(engine_pick) * CtxPerEngine) + CtxW'(local_pick);
      admit_q.port       <= grant_idx;
      admit_q.seq        <= seq_q[grant_idx];
      admit_q.epoch      <= epoch_q;
      admit_q.ts_ingress <= time_i + 1'b1;
      admit_q.len        <= desc_i[grant_idx].len;
      admit_q.ptr        <= desc_i[grant_idx].ptr;
    end
  end

  assign desc_pop_o     = pop_q;
  assign admit_valid_o  = admit_valid_q;
  assign admit_engine_o = admit_engine_q;
  assign admit_local_o  = admit_local_q;
  assign admit_tag_o    = {admit_engine_q, admit_local_q};
  assign admit_o        = admit_q;
  assign admit_bank_o   = admit_q.epoch;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    `LGS_ASSERT(CreditMax_A, credit_q[p] <= CreditW'(Credits), clk_i, !rst_ni)
    `LGS_ASSERT_NEVER(
        CreditOverReturn_A,
        credit_return_i[p] && (credit_q[p] == CreditW'(Credits)) && !(admit && grant[p]), clk_i,
        !rst_ni)
    `LGS_ASSERT(InFlightMax_A, in_flight_q[p] <= InFlightW'(ReorderDepth), clk_i, !rst_ni)
    `LGS_ASSERT_NEVER(InFlightUnderflow_A,
                      release_valid_i && (release_port_i == PortW'(p)) && (in_flight_q[p] == '0),
                      clk_i, !rst_ni)
    `LGS_ASSERT(HeldCounted_A, in_use_q[p] + CtxCountW'(recent_q[p]) >= held[p], clk_i, !rst_ni)
  end
  `LGS_ASSERT_NEVER(CreditUnderflow_A, admit && (credit_q[grant_idx] == '0), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PopEmpty_A, (desc_pop_o & ~desc_valid_i) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(AdmitBusyCtx_A, admit_valid_q && ctx_active_i[admit_flat_q], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PickTaken_A,
                    admit && taken_ctx[int'(engine_pick)*CtxPerEngine+int'(local_pick)], clk_i,
                    !rst_ni)
  `LGS_ASSERT_INIT(EnginesPowerOfTwo_A, (NumEngines & (NumEngines - 1)) == 0)
  `LGS_ASSERT_INIT(CreditsFit_A, Credits <= LaneCreditsMax)
  `LGS_ASSERT_INIT(LoadFits_A, EngineLoadMax <= CtxPerEngine)
  `LGS_ASSERT(OnePop_A, $onehot0(desc_pop_o), clk_i, !rst_ni)

endmodule
