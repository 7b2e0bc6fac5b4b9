`include "lgs_assert.svh"

module lgs_parse
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // port buffers
    input  lgs_frame_desc_t [NumPorts-1:0]               desc_i,
    input  logic            [NumPorts-1:0]               desc_valid_i,
    output logic            [NumPorts-1:0]               desc_pop_o,
    output logic            [NumPorts-1:0]               fetch_req_o,
    output logic            [NumPorts-1:0][BufAddrW-1:0] fetch_addr_o,
    input  logic            [NumPorts-1:0][BufBanks-1:0] fetch_allow_i,
    input  logic            [NumPorts-1:0]               fetch_rvalid_i,
    input  logic            [NumPorts-1:0][BufWordW-1:0] fetch_rdata_i,
    input  logic            [NumPorts-1:0]               credit_return_i,

    // configuration and commit
    input  lgs_cfg_wr_t cfg_i,
    // the parser loads at parse_load and follows the switch through epoch_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        commit_busy_o,
    input  logic        epoch_i,
    output logic        admit_valid_o,
    output logic        admit_bank_o,

    // control slots
    input  logic          ctrl_req_valid_i,
    input  lgs_ctrl_req_t ctrl_req_i,
    output logic          ctrl_req_ready_o,

    // pipeline
    output lgs_slot_t     slot_o,
    output lgs_perr_evt_t perr_evt_o
);

  logic [TimeW-1:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // configuration store, two banks selected by the epoch of each frame. the commit loads the
  // bank of the epoch before the current one, which no frame reads any more, so admission
  // never waits for it
  lgs_parse_global_t [           1:0]                                 parse_global;
  logic              [           1:0][ParseTcamEntries-1:0]           entry_valid;
  logic              [           1:0][ParseTcamEntries-1:0][KeyW-1:0] entry_value;
  logic              [           1:0][ParseTcamEntries-1:0][KeyW-1:0] entry_mask;
  lgs_parse_action_t [           1:0][ParseTcamEntries-1:0]           entry_action;
  logic              [NumEngines-1:0][     ParseStateW-1:0]           policy_state;
  logic              [NumEngines-1:0]                                 policy_bank;
  lgs_policy_e       [NumEngines-1:0]                                 policy;

  lgs_parse_tcam u_tcam (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .copy_i        (commit_i.parse_load),
      .copy_bank_i   (commit_i.bank),
      .valid_o       (entry_valid),
      .value_o       (entry_value),
      .mask_o        (entry_mask),
      .action_o      (entry_action),
      .policy_state_i(policy_state),
      .policy_bank_i (policy_bank),
      .policy_o      (policy),
      .global_o      (parse_global)
  );

  assign commit_busy_o = 1'b0;

  // admission
  logic                                                             admit_valid;
  logic             [      TagW-1:0]                                admit_tag;
  logic             [   EngineW-1:0]                                admit_engine;
  logic             [    LocalW-1:0]                                admit_local;
  lgs_parse_admit_t                                                 admit;
  logic             [    NumCtx-1:0]                                ctx_active;
  logic             [    NumCtx-1:0]                                ctx_done;
  logic             [    NumCtx-1:0]                                ctx_late;
  logic             [    NumCtx-1:0][   PortW-1:0]                  ctx_port;
  logic                                                             release_valid;
  logic             [     PortW-1:0]                                release_port;
  logic             [  NumPorts-1:0][    SeqW-1:0]                  head_seq;
  logic             [  NumPorts-1:0]                                over_share;
  logic             [NumEngines-1:0][NumPorts-1:0][EngineSlotW-1:0] first;

  lgs_parse_dispatch #(
      .NUM_STAGES(NUM_STAGES)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .desc_i         (desc_i),
      .desc_valid_i   (desc_valid_i),
      .desc_pop_o     (desc_pop_o),
      .credit_return_i(credit_return_i),
      .epoch_i        (epoch_i),
      .time_i         (time_q),
      .share_i        ({parse_global[1].share, parse_global[0].share}),
      .ctx_active_i   (ctx_active),
      .ctx_done_i     (ctx_done),
      .ctx_late_i     (ctx_late),
      .ctx_port_i     (ctx_port),
      .release_valid_i(release_valid),
      .release_port_i (release_port),
      .first_i        (first),
      .over_share_o   (over_share),
      .admit_valid_o  (admit_valid),
      .admit_engine_o (admit_engine),
      .admit_local_o  (admit_local),
      .admit_tag_o    (admit_tag),
      .admit_o        (admit),
      .admit_bank_o   (admit_bank_o)
  );

  assign admit_valid_o = admit_valid;

  // window fetch
  lgs_parse_win_ann_t [NumPorts-1:0] win_ann;
  lgs_parse_win_wr_t  [NumPorts-1:0] win_wr;

  lgs_parse_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .admit_valid_i (admit_valid),
      .admit_tag_i   (admit_tag),
      .admit_port_i  (admit.port),
      .admit_len_i   (admit.len),
      .admit_ptr_i   (admit.ptr),
      .fetch_req_o   (fetch_req_o),
      .fetch_addr_o  (fetch_addr_o),
      .fetch_allow_i (fetch_allow_i),
      .fetch_rvalid_i(fetch_rvalid_i),
      .fetch_rdata_i (fetch_rdata_i),
      .win_ann_o     (win_ann),
      .win_wr_o      (win_wr)
  );

  // engines
  logic              [    NumCtx-1:0] ctx_free;
  lgs_parse_offer_t  [NumEngines-1:0] offer;
  lgs_parse_result_t [NumEngines-1:0] result;
  logic              [NumEngines-1:0] taken;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    lgs_parse_engine u_engine (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .engine_i      (EngineW'(e)),
        .alloc_valid_i (admit_valid && (admit_engine == EngineW'(e))),
        .alloc_ctx_i   (admit_local),
        .alloc_i       (admit),
        .init_i        ({parse_global[1].init, parse_global[0].init}),
        .win_ann_i     (win_ann),
        .win_wr_i      (win_wr),
        .entry_valid_i (entry_valid),
        .entry_value_i (entry_value),
        .entry_mask_i  (entry_mask),
        .entry_action_i(entry_action),
        .policy_state_o(policy_state[e]),
        .policy_bank_o (policy_bank[e]),
        .policy_i      (policy[e]),
        .active_o      (ctx_active[e*CtxPerEngine+:CtxPerEngine]),
        .done_o        (ctx_done[e*CtxPerEngine+:CtxPerEngine]),
        .late_o        (ctx_late[e*CtxPerEngine+:CtxPerEngine]),
        .port_o        (ctx_port[e*CtxPerEngine+:CtxPerEngine]),
        .free_o        (ctx_free[e*CtxPerEngine+:CtxPerEngine]),
        .head_seq_i    (head_seq),
        .over_share_i  (over_share),
        .first_o       (first[e]),
        .offer_o       (offer[e]),
        .result_o      (result[e]),
        .taken_i       (taken[e])
    );
  end

  // release order and store access
  lgs_parse_store_op_t [NumPorts-1:0] store_op;
  logic                               out_valid;
  logic                [   PortW-1:0] out_port;
  logic                               ctrl_valid;
  lgs_ctrl_req_t                      ctrl;

  lgs_parse_order u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offer_i         (offer),
      .taken_o         (taken),
      .op_o            (store_op),
      .head_seq_o      (head_seq),
      .release_valid_o (release_valid),
      .release_port_o  (release_port),
      .ctrl_req_valid_i(ctrl_req_valid_i),
      .ctrl_req_i      (ctrl_req_i),
      .ctrl_req_ready_o(ctrl_req_ready_o),
      .out_valid_o     (out_valid),
      .out_port_o      (out_port),
      .ctrl_valid_o    (ctrl_valid),
      .ctrl_o          (ctrl)
  );

  // reorder stores
  lgs_parse_result_t [NumPorts-1:0] store_rdata;

  for (genvar p = 0; p < NumPorts; p++) begin : g_store
    lgs_parse_reorder u_reorder (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .op_i    (store_op[p]),
        .result_i(result),
        .rdata_o (store_rdata[p])
    );
  end

  // output slot
  lgs_slot_t     arb_slot;
  lgs_perr_evt_t arb_perr_evt;

  lgs_parse_arbiter u_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .out_valid_i (out_valid),
      .out_port_i  (out_port),
      .ctrl_valid_i(ctrl_valid),
      .ctrl_i      (ctrl),
      .rdata_i     (store_rdata),
      .slot_o      (arb_slot),
      .perr_evt_o  (arb_perr_evt)
  );

  // checksum sums over the finished image. the sent bytes and the region requests are taken
  // from the store read data in the cycle in which the arbiter registers the slot
  lgs_slot_kind_e [NumPorts-1:0]                 store_kind;
  logic           [NumPorts-1:0]                 store_epoch;
  logic           [NumPorts-1:0][NumHeaders-1:0] store_hdr_valid;
  lgs_csum_info_t [NumPorts-1:0]                 store_csum;

  for (genvar p = 0; p < NumPorts; p++) begin : g_store_csum
    assign store_kind[p]      = store_rdata[p].kind;
    assign store_epoch[p]     = store_rdata[p].epoch;
    assign store_hdr_valid[p] = store_rdata[p].hdr_valid;
    assign store_csum[p]      = store_rdata[p].csum;
  end

  lgs_parse_csum u_csum (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_q),
      .cfg_i            (cfg_i),
      .commit_i         (commit_i),
      .out_valid_i      (out_valid),
      .out_port_i       (out_port),
      .ctrl_valid_i     (ctrl_valid),
      .store_kind_i     (store_kind),
      .store_epoch_i    (store_epoch),
      .store_hdr_valid_i(store_hdr_valid),
      .store_csum_i     (store_csum),
      .slot_i           (arb_slot),
      .perr_evt_i       (arb_perr_evt),
      .slot_o           (slot_o),
      .perr_evt_o       (perr_evt_o)
  );

  // every admitted frame holds exactly one context until its result is captured
  logic [CtxCountW-1:0] ctx_used_q;
  logic [CtxCountW-1:0] active_count;
  logic [CtxCountW-1:0] free_count;

  always_comb begin
    active_count = '0;
    free_count   = '0;
    for (int c = 0; c < NumCtx; c++) begin
      active_count = active_count + CtxCountW'(ctx_active[c]);
      free_count   = free_count + CtxCountW'(ctx_free[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_used_q <= '0;
    end else begin
      ctx_used_q <= ctx_used_q + CtxCountW'(admit_valid) - free_count;
    end
  end

  // each store write records the sequence number of its frame, and each release read must
  // find the next number of its port, counted from zero as dispatch numbers admissions. the
  // head of the order leaf has moved on by one in the cycle of the read
  logic [NumPorts-1:0][ReorderDepth-1:0][SeqW-1:0] stored_seq_q;
  logic [NumPorts-1:0][        SeqW-1:0]           released_seq_q;
  logic [NumPorts-1:0][        SeqW-1:0]           head_ahead;
  logic [NumPorts-1:0]                             read_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_seq_q   <= '0;
      released_seq_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (store_op[p].req && store_op[p].we) begin
          stored_seq_q[p][store_op[p].addr] <= offer[store_op[p].engine].seq;
        end
        if (store_op[p].req && !store_op[p].we) begin
          released_seq_q[p] <= released_seq_q[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      read_in_order[p] = !(store_op[p].req && !store_op[p].we) ||
          (stored_seq_q[p][store_op[p].addr] == released_seq_q[p]);
      head_ahead[p] = head_seq[p] - released_seq_q[p];
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    `LGS_ASSERT(SeqInOrder_A, read_in_order[p], clk_i, !rst_ni)
    `LGS_ASSERT(HeadSeq_A, head_ahead[p] == SeqW'(store_op[p].req && !store_op[p].we), clk_i,
                !rst_ni)
  end
  `LGS_ASSERT(ContextCount_A, active_count == ctx_used_q, clk_i, !rst_ni)

`ifndef SYNTHESIS
  // a commit loads only a bank that no context reads and no admission in progress takes
  logic [NumCtx-1:0] ctx_bank_q;
  logic              load_in_use;

  always_ff @(posedge clk_i) begin
    if (admit_valid) ctx_bank_q[admit_tag] <= admit.epoch;
  end

  always_comb begin
    load_in_use = admit_valid && (admit.epoch == commit_i.bank);
    for (int c = 0; c < NumCtx; c++) begin
      load_in_use |= ctx_active[c] && (ctx_bank_q[c] == commit_i.bank);
    end
  end
`endif

  `LGS_ASSERT_NEVER(LoadBankIdle_A, commit_i.parse_load && load_in_use, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(SlotKindKnown_A, slot_o.meta.kind, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(PopKnown_A, desc_pop_o, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(AdmitDisabled_A, admit_valid && !enable_i, clk_i, !rst_ni)

endmodule
