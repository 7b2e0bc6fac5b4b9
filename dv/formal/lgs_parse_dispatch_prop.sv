module lgs_parse_dispatch_prop
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned                NUM_STAGES = NumStagesDefault,
    parameter bit                         CTX_MODEL  = 1'b1,
    parameter int unsigned                LIVE_CTX   = NumCtx,
    parameter bit          [NumPorts-1:0] TRAFFIC    = '1,
    parameter bit                         COMMITS    = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                            enable_i,
    input lgs_frame_desc_t [  NumPorts-1:0]                                desc_i,
    input logic            [  NumPorts-1:0]                                desc_valid_i,
    input logic            [  NumPorts-1:0]                                credit_return_i,
    input logic            [     TimeW-1:0]                                time_i,
    input logic                                                            load_i,
    input logic                                                            switch_i,
    input logic            [  NumPorts-1:0][  ShareW-1:0]                  share_i,
    input logic            [    NumCtx-1:0]                                finish_i,
    input logic            [    NumCtx-1:0]                                free_i,
    input logic            [    NumCtx-1:0]                                late_i,
    input logic            [    NumCtx-1:0][   PortW-1:0]                  ctx_port_i,
    input logic                                                            release_valid_i,
    input logic            [     PortW-1:0]                                release_port_i,
    input logic            [NumEngines-1:0][NumPorts-1:0][EngineSlotW-1:0] first_i
);

  localparam int unsigned Credits = lgs_lane_credits(NUM_STAGES);

  logic             [NumPorts-1:0]            desc_pop;
  logic             [NumPorts-1:0]            over_share;
  logic                                       admit_valid;
  logic             [ EngineW-1:0]            admit_engine;
  logic             [  LocalW-1:0]            admit_local;
  logic             [    TagW-1:0]            admit_tag;
  lgs_parse_admit_t                           admit;
  logic                                       admit_bank;

  // contexts: taken at an admission from the next cycle on, finished at any time after, and
  // freed at any time after they finished, idle from the cycle after the free. contexts from
  // LIVE_CTX on hold frames that never finish, of the ports in turn. without the model every
  // context input is free
  logic             [  NumCtx-1:0]            active_q;
  logic             [  NumCtx-1:0]            done_q;
  logic             [  NumCtx-1:0][PortW-1:0] port_q;
  logic             [  NumCtx-1:0]            active;
  logic             [  NumCtx-1:0]            done;
  logic             [  NumCtx-1:0][PortW-1:0] port;
  logic             [  NumCtx-1:0]            late;
  logic             [    CtxW-1:0]            admit_ctx;

  always_comb begin
    admit_ctx = CtxW'({admit_engine, admit_local});
    if (CTX_MODEL) begin
      active = active_q;
      done   = done_q;
      port   = port_q;
      late   = late_i & active_q & ~done_q;
      for (int c = LIVE_CTX; c < NumCtx; c++) begin
        active[c] = 1'b1;
        done[c]   = 1'b0;
        port[c]   = PortW'(c % NumPorts);
        late[c]   = 1'b0;
      end
    end else begin
      active = finish_i;
      done   = free_i;
      port   = ctx_port_i;
      late   = late_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      done_q   <= '0;
      port_q   <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (active_q[c] && done_q[c] && free_i[c]) begin
          active_q[c] <= 1'b0;
          done_q[c]   <= 1'b0;
        end else if (active_q[c] && finish_i[c]) begin
          done_q[c] <= 1'b1;
        end
      end
      if (admit_valid) begin
        active_q[admit_ctx] <= 1'b1;
        done_q[admit_ctx]   <= 1'b0;
        port_q[admit_ctx]   <= admit.port;
      end
    end
  end

  // commits as the command engine makes them: the epoch moves on at a switch, and a load
  // writes the shares of the idle bank, the bank of the epoch before the current one. neither
  // comes within DrainGuard cycles of a switch, as the engine's drain keeps them apart
  localparam int unsigned DrainGuard = 4;
  localparam int unsigned GuardW = $clog2(DrainGuard + 1);

  logic                                        epoch_q;
  logic [GuardW-1:0]                           guard_q;
  logic                                        settled;
  logic [       1:0][NumPorts-1:0][ShareW-1:0] share_q;

  assign settled = guard_q == GuardW'(DrainGuard);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      guard_q <= '0;
    end else if (COMMITS && switch_i && settled) begin
      epoch_q <= !epoch_q;
      guard_q <= '0;
    end else if (!settled) begin
      guard_q <= guard_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      share_q <= {2{share_i}};
    end else if (COMMITS && load_i && settled && !switch_i) begin
      share_q[!epoch_q] <= share_i;
    end
  end

  lgs_parse_dispatch #(
      .NUM_STAGES(NUM_STAGES)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .desc_i         (desc_i),
      .desc_valid_i   (desc_valid_i & TRAFFIC),
      .desc_pop_o     (desc_pop),
      .credit_return_i(credit_return_i),
      .epoch_i        (epoch_q),
      .time_i         (time_i),
      .share_i        (share_q),
      .ctx_active_i   (active),
      .ctx_done_i     (done),
      .ctx_late_i     (late),
      .ctx_port_i     (port),
      .release_valid_i(release_valid_i),
      .release_port_i (release_port_i),
      .first_i        (first_i),
      .over_share_o   (over_share),
      .admit_valid_o  (admit_valid),
      .admit_engine_o (admit_engine),
      .admit_local_o  (admit_local),
      .admit_tag_o    (admit_tag),
      .admit_o        (admit),
      .admit_bank_o   (admit_bank)
  );

  lgs_parse_dispatch_sva #(
      .CHECK_INPUTS (1'b0),
      .STEADY_SHARES(!COMMITS)
  ) u_sva (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_q),
      .share_i        (share_q),
      .ctx_active_i   (active),
      .ctx_port_i     (port),
      .release_valid_i(release_valid_i),
      .release_port_i (release_port_i),
      .admit_valid_i  (admit_valid),
      .admit_engine_i (admit_engine),
      .admit_local_i  (admit_local),
      .admit_i        (admit),
      .admit_bank_i   (admit_bank)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // the lanes return a credit only for a frame of their port that has been admitted, and
  // the order leaf releases only a frame in flight
  logic [NumPorts-1:0][CreditW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        owed_q[p] <= owed_q[p] + CreditW'(admit_valid && admit.port == PortW'(p)) -
                     CreditW'(credit_return_i[p]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        assume (!credit_return_i[p] || owed_q[p] != '0);
        if (CTX_MODEL) begin
          assume (share_q[0][p] >= ShareW'((NumCtx - LIVE_CTX) / NumPorts));
          assume (share_q[1][p] >= ShareW'((NumCtx - LIVE_CTX) / NumPorts));
        end
      end
      assume (!release_valid_i || u_sva.flight_q[release_port_i] != '0);
      if (!COMMITS) begin
        assume (share_q[0] == share_q[1]);
      end
    end
  end

  // a port at its share, a context reused, and admissions of two epochs in consecutive
  // cycles
  logic [NumCtx-1:0] reused_q;
  logic              admit_valid_q;
  logic              admit_epoch_q;
  logic              live_held;

  always_comb begin
    live_held = 1'b0;
    for (int c = 0; c < LIVE_CTX; c++) begin
      live_held |= active[c] && port[c] == PortW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reused_q      <= '0;
      admit_valid_q <= 1'b0;
      admit_epoch_q <= 1'b0;
    end else begin
      if (admit_valid) begin
        reused_q[admit_ctx] <= 1'b1;
      end
      admit_valid_q <= admit_valid;
      admit_epoch_q <= admit.epoch;
    end
  end

  always_comb begin
    if (rst_ni) begin
      ShareLimit_C :
      cover (u_sva.held[1] == CtxCountW'(share_q[epoch_q][1]) && live_held && desc_valid_i[1]);
      Reused_C : cover (admit_valid && reused_q[admit_ctx]);
      EpochSwitch_C : cover (admit_valid && admit_valid_q && admit.epoch != admit_epoch_q);
    end
  end

endmodule
