`include "lgs_assert.svh"

module lgs_parse_dispatch
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        enable_i,
    input  lgs_frame_desc_t  [NumPorts-1:0]             desc_i,
    input  logic             [NumPorts-1:0]             desc_valid_i,
    output logic             [NumPorts-1:0]             desc_pop_o,
    input  logic             [NumPorts-1:0]             credit_return_i,
    input  logic                                        epoch_i,
    input  logic             [   TimeW-1:0]             time_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the parser keeps one active copy, so the bank of a load is not needed
    input  lgs_commit_t                                 commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        commit_busy_o,
    output logic                                        copy_o,
    input  logic             [NumPorts-1:0][ShareW-1:0] share_i,
    input  logic             [  NumCtx-1:0]             ctx_active_i,
    input  logic                                        release_valid_i,
    input  logic             [   PortW-1:0]             release_port_i,
    output logic                                        admit_valid_o,
    output logic             [    CtxW-1:0]             admit_ctx_o,
    output logic             [ EngineW-1:0]             admit_engine_o,
    output logic             [  LocalW-1:0]             admit_local_o,
    output lgs_parse_admit_t                            admit_o,
    output logic                                        admit_bank_o
);

  typedef enum logic [1:0] {
    DispRun   = 2'd0,
    DispDrain = 2'd1,
    DispHold  = 2'd2
  } disp_state_e;

  localparam int unsigned Credits = lgs_lane_credits(NUM_STAGES);

  disp_state_e                               state_q;
  logic        [NumPorts-1:0][  CreditW-1:0] credit_q;
  logic        [NumPorts-1:0][CtxCountW-1:0] in_use_q;
  logic        [NumPorts-1:0][     SeqW-1:0] seq_q;
  logic                                      last_valid_q;
  logic        [   PortW-1:0]                last_port_q;

  // commit pause
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DispRun;
    end else begin
      unique case (state_q)
        DispRun:   if (commit_i.load) state_q <= DispDrain;
        DispDrain: if (ctx_active_i == '0) state_q <= DispHold;
        DispHold:  if (commit_i.switch_epoch) state_q <= DispRun;
        default:   state_q <= DispRun;
      endcase
    end
  end

  assign commit_busy_o = (state_q == DispDrain);
  assign copy_o        = (state_q == DispDrain) && (ctx_active_i == '0);

  // context choice: the engine with the fewest contexts in use
  logic [NumEngines-1:0][LocalCountW-1:0] engine_load;
  logic [NumEngines-1:0][LocalCountW-1:0] tree_load;
  logic [NumEngines-1:0][    EngineW-1:0] tree_idx;
  logic [   EngineW-1:0]                  engine_pick;
  logic [    LocalW-1:0]                  local_pick;
  logic                                   ctx_free;

  always_comb begin
    ctx_free = !(&ctx_active_i);
    for (int e = 0; e < NumEngines; e++) begin
      engine_load[e] = '0;
      for (int l = 0; l < CtxPerEngine; l++) begin
        engine_load[e] = engine_load[e] + LocalCountW'(ctx_active_i[e*CtxPerEngine+l]);
      end
    end

    // minimum tree, the lower engine wins a tie
    tree_load = engine_load;
    for (int e = 0; e < NumEngines; e++) begin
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
    local_pick  = '0;
    for (int l = CtxPerEngine - 1; l >= 0; l--) begin
      if (!ctx_active_i[CtxW'(engine_pick*CtxPerEngine)+CtxW'(l)]) local_pick = LocalW'(l);
    end
  end

  // port choice
  logic [NumPorts-1:0] eligible;
  logic [NumPorts-1:0] grant;
  logic [   PortW-1:0] grant_idx;
  logic                admit;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      eligible[p] = enable_i && (state_q == DispRun) && desc_valid_i[p] && ctx_free &&
                    (credit_q[p] != '0) &&
                    (in_use_q[p] < CtxCountW'(share_i[p])) &&
                    !(last_valid_q && (last_port_q == PortW'(p)));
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

  assign admit              = |eligible;
  assign desc_pop_o         = grant;

  assign admit_valid_o      = admit;
  assign admit_ctx_o        = CtxW'(engine_pick * CtxPerEngine) + CtxW'(local_pick);
  assign admit_engine_o     = engine_pick;
  assign admit_local_o      = local_pick;
  assign admit_o.port       = grant_idx;
  assign admit_o.seq        = seq_q[grant_idx];
  assign admit_o.epoch      = epoch_i;
  assign admit_o.ts_ingress = time_i;
  assign admit_o.len        = desc_i[grant_idx].len;
  assign admit_o.ptr        = desc_i[grant_idx].ptr;
  assign admit_bank_o       = epoch_i;

  // per-port counters
  logic [NumPorts-1:0] taken;
  logic [NumPorts-1:0] released;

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
      in_use_q     <= '0;
      seq_q        <= '0;
      last_valid_q <= 1'b0;
      last_port_q  <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        credit_q[p] <= credit_q[p] - CreditW'(taken[p]) + CreditW'(credit_return_i[p]);
        in_use_q[p] <= in_use_q[p] + CtxCountW'(taken[p]) - CtxCountW'(released[p]);
        if (taken[p]) seq_q[p] <= seq_q[p] + 1'b1;
      end
      last_valid_q <= admit;
      last_port_q  <= grant_idx;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    `LGS_ASSERT(CreditMax_A, credit_q[p] <= CreditW'(Credits), clk_i, !rst_ni)
    `LGS_ASSERT_NEVER(
        CreditOverReturn_A,
        credit_return_i[p] && (credit_q[p] == CreditW'(Credits)) && !(admit && grant[p]), clk_i,
        !rst_ni)
    `LGS_ASSERT_NEVER(InUseUnderflow_A,
                      release_valid_i && (release_port_i == PortW'(p)) && (in_use_q[p] == '0),
                      clk_i, !rst_ni)
  end
  `LGS_ASSERT_NEVER(CreditUnderflow_A, admit && (credit_q[grant_idx] == '0), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PopEmpty_A, (desc_pop_o & ~desc_valid_i) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(AdmitBusyCtx_A, admit && ctx_active_i[admit_ctx_o], clk_i, !rst_ni)
  `LGS_ASSERT_INIT(EnginesPowerOfTwo_A, (NumEngines & (NumEngines - 1)) == 0)
  `LGS_ASSERT_INIT(CreditsFit_A, Credits <= LaneCreditsMax)
  `LGS_ASSERT(OnePop_A, $onehot0(desc_pop_o), clk_i, !rst_ni)
  `LGS_ASSERT(PortNotTwice_A, admit && $past(admit) |-> grant_idx != $past(grant_idx), clk_i,
              !rst_ni)
  `LGS_ASSERT(NoAdmitPaused_A, state_q != DispRun |-> !admit, clk_i, !rst_ni)

endmodule
