`include "lgs_assert.svh"

module lgs_stage
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
  import lgs_cntmtr_pkg::CntMtrLatency;
#(
    parameter int unsigned EXACT_DEPTH  = ExactDepthDefault,
    parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
    parameter int unsigned SALU_DEPTH   = SaluDepthDefault
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic         [StageW-1:0] stage_i,
    input  lgs_slot_t                 slot_i,
    output lgs_slot_t                 slot_o,
    input  lgs_cfg_wr_t               cfg_i,
    input  lgs_commit_t               commit_i,
    output logic                      commit_busy_o,
    input  logic                      tbl_req_valid_i,
    input  lgs_tbl_req_t              tbl_req_i,
    output logic                      tbl_req_ready_o,
    output lgs_tbl_rsp_t              tbl_rsp_o,
    output lgs_ecc_sum_t              ecc_sum_o,
    output logic                      init_done_o
);

  localparam int unsigned TcamIndexW = $clog2(TCAM_ENTRIES);
  localparam int unsigned SaluIndexW = $clog2(SALU_DEPTH);
  localparam int unsigned DelayDepth = 16;
  localparam int unsigned DelayAddrW = $clog2(DelayDepth);
  localparam int unsigned DelayRead = WordCycle - 1;
  localparam int unsigned TcamEntryW = $bits(lgs_tcam_entry_t);
  localparam int unsigned TcamOperandWords = (TcamEntryW + 31) / 32;
  localparam int unsigned CntmtrOperandWords = (CntmtrOperandW + 31) / 32;

  // metadata of the slot that entered k cycles ago in meta_q[k]
  lgs_meta_t [StageLatency-1:1] meta_q;
  lgs_meta_t [StageLatency-1:0] meta;

  assign meta = {meta_q, slot_i.meta};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      meta_q <= meta[StageLatency-2:0];
    end
  end

  function automatic logic is_packet(lgs_slot_kind_e kind);
    return kind == SlotPkt;
  endfunction

  function automatic logic is_scrub(lgs_slot_kind_e kind);
    return kind == SlotScrub;
  endfunction

  function automatic logic is_own(lgs_slot_kind_e kind, logic [StageW-1:0] stage,
                                  logic [StageW-1:0] own);
    return kind == SlotCtrl && stage == own;
  endfunction

  // phv delay line up to the action word
  logic     [DelayAddrW-1:0] delay_ptr_q;
  lgs_phv_t                  phv_delayed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_ptr_q <= '0;
    end else begin
      delay_ptr_q <= delay_ptr_q + 1'b1;
    end
  end

  lgs_ram_1r1w #(
      .WIDTH(PhvW),
      .DEPTH(DelayDepth)
  ) u_delay (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(delay_ptr_q - DelayAddrW'(DelayRead)),
      .rdata_o(phv_delayed),
      .we_i   (1'b1),
      .waddr_i(delay_ptr_q),
      .wdata_i(slot_i.phv)
  );

  // tcam write operand, carried from the input to the tcam cycle
  logic [TcamCycle:1][TcamEntryW-1:0] tcam_operand_q;

  always_ff @(posedge clk_i) begin
    tcam_operand_q[1] <= TcamEntryW'(slot_i.phv.w[CtrlOperandW0+:TcamOperandWords]);
    for (int unsigned k = 2; k <= TcamCycle; k++) begin
      tcam_operand_q[k] <= tcam_operand_q[k-1];
    end
  end

  // stage policy
  lgs_stage_policy_t       policy_shadow_q;
  lgs_stage_policy_t [1:0] policy_bank_q;
  logic                    policy_write;

  assign policy_write = cfg_i.valid && cfg_i.stage == stage_i && cfg_i.target == CfgStagePolicy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_shadow_q <= '0;
      policy_bank_q   <= '0;
    end else begin
      if (policy_write) begin
        policy_shadow_q <= cfg_i.data[$bits(lgs_stage_policy_t)-1:0];
      end
      if (commit_i.load) begin
        policy_bank_q[commit_i.bank] <= policy_shadow_q;
      end
    end
  end

  // key and hashes
  logic                        xbar_valid;
  logic [8*LookupKeyBytes-1:0] key;
  logic [                31:0] hash0;
  logic [                31:0] hash1;
  logic [                31:0] crc_a;
  logic [                31:0] crc_b;
  logic [                31:0] seed_a;
  logic [                31:0] seed_b;

  lgs_xbar_hash u_xbar_hash (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stage_i (stage_i),
      .cfg_i   (cfg_i),
      .commit_i(commit_i),
      .valid_i (is_packet(meta[0].kind)),
      .epoch_i (meta[0].epoch),
      .phv_i   (slot_i.phv),
      .seed_a_i(seed_a),
      .seed_b_i(seed_b),
      .valid_o (xbar_valid),
      .key_o   (key),
      .hash0_o (hash0),
      .hash1_o (hash1),
      .crc_a_o (crc_a),
      .crc_b_o (crc_b)
  );

  // exact table
  logic                             exact_valid;
  logic                             exact_hit;
  logic                             exact_dbe;
  logic         [   ActionIdxW-1:0] exact_action;
  logic         [  ActionDataW-1:0] exact_data;
  lgs_ecc_evt_t [EccExactPorts-1:0] exact_ecc;
  logic                             exact_init_done;

  lgs_exact #(
      .DEPTH(EXACT_DEPTH)
  ) u_exact (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_i        (stage_i),
      .lkp_valid_i    (xbar_valid),
      .lkp_key_i      (key[ExactKeyW-1:0]),
      .lkp_crc_a_i    (crc_a),
      .lkp_crc_b_i    (crc_b),
      .res_valid_o    (exact_valid),
      .res_hit_o      (exact_hit),
      .res_dbe_o      (exact_dbe),
      .res_action_o   (exact_action),
      .res_data_o     (exact_data),
      .seed_a_o       (seed_a),
      .seed_b_o       (seed_b),
      .tbl_req_valid_i(tbl_req_valid_i),
      .tbl_req_i      (tbl_req_i),
      .tbl_req_ready_o(tbl_req_ready_o),
      .tbl_rsp_o      (tbl_rsp_o),
      .scrub_valid_i  (is_scrub(meta[ExactCycle].kind)),
      .scrub_index_i  (meta[ExactCycle].ctrl.index),
      .ecc_evt_o      (exact_ecc),
      .init_done_o    (exact_init_done)
  );

  // tcam, looked up two cycles after the exact table so both answer together
  logic            [TcamCycle-ExactCycle:1][TcamKeyW-1:0] tcam_key_q;
  logic                                                   tcam_valid;
  logic                                                   tcam_hit;
  logic            [        ActionIdxW-1:0]               tcam_action;
  logic            [       ActionDataW-1:0]               tcam_data;
  logic            [      TcamKeyBytes-1:0][         7:0] tcam_key_bytes;
  logic                                                   tcam_write;
  lgs_tcam_entry_t                                        tcam_entry;

  for (genvar i = 0; i < TcamKeyBytes; i++) begin : g_tcam_key
    assign tcam_key_bytes[TcamKeyBytes-1-i] = key[8*(TcamKeyBase+i)+:8];
  end

  always_ff @(posedge clk_i) begin
    tcam_key_q[1] <= tcam_key_bytes;
    for (int unsigned k = 2; k <= TcamCycle - ExactCycle; k++) begin
      tcam_key_q[k] <= tcam_key_q[k-1];
    end
  end

  assign tcam_write = is_own(
      meta[TcamCycle].kind, meta[TcamCycle].ctrl.stage, stage_i
  ) && meta[TcamCycle].ctrl.op == CtrlTcamWrite;
  assign tcam_entry = tcam_operand_q[TcamCycle];

  lgs_tcam #(
      .ENTRIES(TCAM_ENTRIES)
  ) u_tcam (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lkp_valid_i (is_packet(meta[TcamCycle].kind)),
      .lkp_key_i   (tcam_key_q[TcamCycle-ExactCycle]),
      .res_valid_o (tcam_valid),
      .res_hit_o   (tcam_hit),
      .res_action_o(tcam_action),
      .res_data_o  (tcam_data),
      .wr_valid_i  (tcam_write),
      .wr_index_i  (meta[TcamCycle].ctrl.index[TcamIndexW-1:0]),
      .wr_entry_i  (tcam_entry)
  );

  // match resolution
  lgs_stage_policy_t                   policy;
  logic                                use_exact;
  logic                                use_tcam;
  logic                                use_error;
  logic              [ ActionIdxW-1:0] action_index;
  logic              [ActionDataW-1:0] action_data;

  assign policy = policy_bank_q[meta[ResolveCycle].epoch];

  always_comb begin
    logic exact_clean;
    logic tcam_clean;
    exact_clean = exact_hit && !policy.exact_off;
    tcam_clean  = tcam_hit && !policy.tcam_off;
    use_tcam    = tcam_clean && (!exact_clean || policy.tcam_first);
    use_exact   = exact_clean && !use_tcam;
    use_error   = !exact_clean && !tcam_clean && exact_dbe && !policy.exact_off;
    if (use_exact) begin
      action_index = exact_action;
      action_data  = exact_data;
    end else if (use_tcam) begin
      action_index = tcam_action;
      action_data  = tcam_data;
    end else if (use_error) begin
      action_index = policy.error_action;
      action_data  = policy.error_data;
    end else begin
      action_index = policy.default_action;
      action_data  = policy.default_data;
    end
  end

  // operands that wait for the action word
  localparam int unsigned HashWait = WordCycle - XbarLatency;

  logic [WordCycle:ResolveCycle+1][ActionDataW-1:0]       action_data_q;
  logic [              HashWait:1][            1:0][31:0] hash_q;

  always_ff @(posedge clk_i) begin
    action_data_q[ResolveCycle+1] <= action_data;
    for (int unsigned k = ResolveCycle + 2; k <= WordCycle; k++) begin
      action_data_q[k] <= action_data_q[k-1];
    end
    hash_q[1] <= {hash1, hash0};
    for (int unsigned k = 2; k <= HashWait; k++) begin
      hash_q[k] <= hash_q[k-1];
    end
  end

  // action word and operations
  lgs_salu_req_t      [     NumSalu-1:0]       salu_req;
  lgs_cntmtr_req_t                             cntmtr_req;
  logic               [     NumSalu-1:0]       salu_out_valid;
  logic               [     NumSalu-1:0][31:0] salu_out_value;
  logic               [     NumSalu-1:0]       salu_unit_valid;
  logic               [     NumSalu-1:0][31:0] salu_unit_value;
  logic                                        color_valid;
  logic               [      ColorW-1:0]       color;
  lgs_stateful_dest_t                          stateful_dest;
  lgs_phv_t                                    action_phv;
  logic               [  NumHeaders-1:0]       hdr_set;
  logic               [  NumHeaders-1:0]       hdr_clear;
  lgs_ecc_evt_t       [ActionCopies-1:0]       action_ecc;
  logic                                        action_busy;
  logic                                        action_init_done;

  lgs_action #(
      .SALU_DEPTH(SALU_DEPTH)
  ) u_action (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (stage_i),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .error_index_i(policy_shadow_q.error_action),
      .commit_busy_o(action_busy),
      .rd_valid_i   (is_packet(meta[ResolveCycle].kind)),
      .rd_epoch_i   (meta[ResolveCycle].epoch),
      .rd_index_i   (action_index),
      .scrub_valid_i(is_scrub(meta[ResolveCycle].kind)),
      .scrub_index_i(meta[ResolveCycle].ctrl.index[ActionAddrW-1:0]),
      .phv_i        (phv_delayed),
      .action_data_i(action_data_q[WordCycle]),
      .hash0_i      (hash_q[HashWait][0]),
      .hash1_i      (hash_q[HashWait][1]),
      .salu_req_o   (salu_req),
      .cntmtr_req_o (cntmtr_req),
      .dest_o       (stateful_dest),
      .phv_o        (action_phv),
      .hdr_set_o    (hdr_set),
      .hdr_clear_o  (hdr_clear),
      .ecc_evt_o    (action_ecc),
      .init_done_o  (action_init_done)
  );

  // control operands for the stateful units
  logic [CntmtrOperandW-1:0] ctl_operand_q;

  always_ff @(posedge clk_i) begin
    ctl_operand_q <= CntmtrOperandW'(phv_delayed.w[CtrlOperandW0+:CntmtrOperandWords]);
  end

  // stateful arrays
  // the units take only a few fields of the metadata
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_meta_t                        request_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             request_own;
  logic         [NumSalu-1:0]       salu_ctl_valid;
  lgs_ctrl_op_e                     unit_ctl_op;
  logic         [NumSalu-1:0]       salu_ctl_rvalid;
  logic         [NumSalu-1:0][63:0] salu_ctl_rdata;
  lgs_status_e  [NumSalu-1:0]       salu_ctl_status;
  logic         [NumSalu-1:0]       salu_unit_rvalid;
  logic         [NumSalu-1:0][63:0] salu_unit_rdata;
  lgs_status_e  [NumSalu-1:0]       salu_unit_status;
  lgs_ecc_evt_t [NumSalu-1:0]       salu_ecc;
  logic         [NumSalu-1:0]       salu_busy;
  logic         [NumSalu-1:0]       salu_init_done;

  assign request_meta = meta[RequestCycle];
  assign request_own  = is_own(request_meta.kind, request_meta.ctrl.stage, stage_i);
  assign unit_ctl_op  = is_scrub(request_meta.kind) ? CtrlScrub : request_meta.ctrl.op;

  for (genvar a = 0; a < NumSalu; a++) begin : g_salu
    assign salu_ctl_valid[a] = is_scrub(
        request_meta.kind
    ) || (request_own && request_meta.ctrl.op inside {CtrlRegRead, CtrlRegWrite} &&
          request_meta.ctrl.array == 1'(a));

    lgs_salu #(
        .DEPTH(SALU_DEPTH)
    ) u_salu (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .stage_i      (stage_i),
        .array_i      (1'(a)),
        .cfg_i        (cfg_i),
        .commit_i     (commit_i),
        .commit_busy_o(salu_busy[a]),
        .req_valid_i  (salu_req[a].valid),
        .req_epoch_i  (request_meta.epoch),
        .req_prog_i   (salu_req[a].prog),
        .req_index_i  (salu_req[a].index[SaluIndexW-1:0]),
        .req_opnd_i   (salu_req[a].opnd),
        .out_valid_o  (salu_unit_valid[a]),
        .out_value_o  (salu_unit_value[a]),
        .ctl_valid_i  (salu_ctl_valid[a]),
        .ctl_op_i     (unit_ctl_op),
        .ctl_index_i  (request_meta.ctrl.index[SaluIndexW-1:0]),
        .ctl_wdata_i  (ctl_operand_q[63:0]),
        .ctl_rvalid_o (salu_unit_rvalid[a]),
        .ctl_rdata_o  (salu_unit_rdata[a]),
        .ctl_status_o (salu_unit_status[a]),
        .ecc_evt_o    (salu_ecc[a]),
        .init_done_o  (salu_init_done[a])
    );
  end

  // stateful array results wait for the meter colour
  typedef struct packed {
    logic [NumSalu-1:0]        valid;
    logic [NumSalu-1:0][31:0]  value;
    logic [NumSalu-1:0]        rvalid;
    logic [NumSalu-1:0][63:0]  rdata;
    lgs_status_e [NumSalu-1:0] status;
  } salu_result_t;

  salu_result_t [SaluDelay:0] salu_result;
  salu_result_t [SaluDelay:1] salu_result_q;

  assign salu_result[0] = '{
          valid: salu_unit_valid,
          value: salu_unit_value,
          rvalid: salu_unit_rvalid,
          rdata: salu_unit_rdata,
          status: salu_unit_status
      };

  for (genvar d = 1; d <= SaluDelay; d++) begin : g_salu_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        salu_result_q[d] <= '0;
      end else begin
        salu_result_q[d] <= salu_result[d-1];
      end
    end

    assign salu_result[d] = salu_result_q[d];
  end

  assign salu_out_valid  = salu_result[SaluDelay].valid;
  assign salu_out_value  = salu_result[SaluDelay].value;
  assign salu_ctl_rvalid = salu_result[SaluDelay].rvalid;
  assign salu_ctl_rdata  = salu_result[SaluDelay].rdata;
  assign salu_ctl_status = salu_result[SaluDelay].status;

  // counters and meters
  logic                           cntmtr_ctl_valid;
  logic                           cntmtr_ctl_rvalid;
  logic         [CtrlResultW-1:0] cntmtr_ctl_rdata;
  lgs_status_e                    cntmtr_ctl_status;
  lgs_ecc_evt_t                   cnt_ecc;
  lgs_ecc_evt_t                   mtr_ecc;
  logic                           cntmtr_init_done;

  assign cntmtr_ctl_valid = is_scrub(
      request_meta.kind
  ) || (request_own && request_meta.ctrl.op inside {CtrlCntRead, CtrlMeterCfg, CtrlMeterRead});

  lgs_cntmtr u_cntmtr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (cntmtr_req.valid),
      .cnt_en_i     (cntmtr_req.cnt_en),
      .cnt_index_i  (cntmtr_req.cnt_index),
      .bytes_i      (request_meta.frame_len),
      .mtr_en_i     (cntmtr_req.mtr_en),
      .mtr_index_i  (cntmtr_req.mtr_index),
      .color_in_i   (cntmtr_req.color_in),
      .time_i       (request_meta.ts_pipe),
      .color_valid_o(color_valid),
      .color_o      (color),
      .ctl_valid_i  (cntmtr_ctl_valid),
      .ctl_op_i     (unit_ctl_op),
      .ctl_index_i  (request_meta.ctrl.index),
      .ctl_clear_i  (request_meta.ctrl.clear),
      .ctl_wdata_i  (ctl_operand_q),
      .ctl_rvalid_o (cntmtr_ctl_rvalid),
      .ctl_rdata_o  (cntmtr_ctl_rdata),
      .ctl_status_o (cntmtr_ctl_status),
      .cnt_ecc_evt_o(cnt_ecc),
      .mtr_ecc_evt_o(mtr_ecc),
      .init_done_o  (cntmtr_init_done)
  );

  // packet results, control results or the slot as it came, in the output
  // register
  lgs_meta_t                     merge_meta;
  logic                          merge_own;
  logic        [CtrlResultW-1:0] ctrl_result;
  lgs_status_e                   ctrl_status;

  assign merge_meta = meta[MergeCycle];
  assign merge_own  = is_own(merge_meta.kind, merge_meta.ctrl.stage, stage_i);

  always_comb begin
    ctrl_result = '0;
    ctrl_status = StBadOpcode;
    unique case (merge_meta.ctrl.op)
      CtrlTcamWrite: begin
        ctrl_status = StOk;
      end
      CtrlRegRead, CtrlRegWrite: begin
        ctrl_result = CtrlResultW'(salu_ctl_rdata[merge_meta.ctrl.array]);
        ctrl_status = salu_ctl_status[merge_meta.ctrl.array];
      end
      CtrlCntRead, CtrlMeterCfg, CtrlMeterRead: begin
        ctrl_result = cntmtr_ctl_rdata;
        ctrl_status = cntmtr_ctl_status;
      end
      default: ;
    endcase
  end

  lgs_stage_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .meta_i       (merge_meta),
      .own_i        (merge_own),
      .phv_i        (action_phv),
      .hdr_set_i    (hdr_set),
      .hdr_clear_i  (hdr_clear),
      .dest_i       (stateful_dest),
      .salu_valid_i (salu_out_valid),
      .salu_value_i (salu_out_value),
      .color_valid_i(color_valid),
      .color_i      (color),
      .ctrl_result_i(ctrl_result),
      .ctrl_status_i(ctrl_status),
      .slot_o       (slot_o)
  );

  // ecc events in source order, commit and sweep
  lgs_stage_ecc u_ecc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .evt_i ({mtr_ecc, cnt_ecc, salu_ecc, action_ecc, exact_ecc}),
      .sum_o (ecc_sum_o)
  );

  assign commit_busy_o = action_busy || (|salu_busy);
  assign init_done_o = action_init_done && exact_init_done && (&salu_init_done) && cntmtr_init_done;

  // assertions
  logic [NumSalu:0] own_ctrl_request;

  assign own_ctrl_request = {cntmtr_ctl_valid, salu_ctl_valid} & {(NumSalu + 1) {!is_scrub(
      request_meta.kind
  )}};

  `LGS_ASSERT_INIT(TcamEntriesPow2_A, (TCAM_ENTRIES & (TCAM_ENTRIES - 1)) == 0)
  `LGS_ASSERT_INIT(LatencyBudget_A, MergeCycle + 1 == StageLatency)
  `LGS_ASSERT_INIT(MeterLatency_A, StatefulLatency == CntMtrLatency)
  `LGS_ASSERT_INIT(DelayFits_A, DelayRead < DelayDepth)
  `LGS_ASSERT(NoSlotBeforeInit_A, !init_done_o |-> slot_i.meta.kind == SlotNone, clk_i, !rst_ni)
  // the checks below span the whole stage on purpose
  /* verilator lint_off TICKCOUNT */
  `LGS_ASSERT(FixedLatency_A, init_done_o |-> slot_o.meta.kind == $past(slot_i.meta.kind,
                                                                        StageLatency), clk_i,
              !rst_ni)
  `LGS_ASSERT(EpochKept_A, init_done_o |-> slot_o.meta.epoch == $past(slot_i.meta.epoch,
                                                                      StageLatency), clk_i, !rst_ni)
  /* verilator lint_on TICKCOUNT */
  `LGS_ASSERT(OneCtrlOp_A, $onehot0(own_ctrl_request), clk_i, !rst_ni)
  `LGS_ASSERT(TcamWriteAlone_A,
              request_own && request_meta.ctrl.op == CtrlTcamWrite |-> own_ctrl_request == '0,
              clk_i, !rst_ni)
  `LGS_ASSERT(TcamWriteCtrlOnly_A, tcam_write |-> meta[TcamCycle].kind == SlotCtrl, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(
      CtrlWithRequest_A,
      (salu_ctl_valid & {salu_req[1].valid, salu_req[0].valid}) != '0 || (cntmtr_ctl_valid && cntmtr_req.valid),
      clk_i, !rst_ni)
  `LGS_ASSERT(ExactAligned_A, exact_valid == is_packet(meta[ResolveCycle].kind), clk_i, !rst_ni)
  `LGS_ASSERT(TcamAligned_A, tcam_valid == is_packet(meta[ResolveCycle].kind), clk_i, !rst_ni)
  `LGS_ASSERT(
      SaluCtrlAnswer_A,
      merge_own && merge_meta.ctrl.op == CtrlRegRead |-> salu_ctl_rvalid[merge_meta.ctrl.array],
      clk_i, !rst_ni)
  `LGS_ASSERT(CntmtrCtrlAnswer_A,
              merge_own && merge_meta.ctrl.op == CtrlCntRead |-> cntmtr_ctl_rvalid, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(SlotKindKnown_A, slot_o.meta.kind, clk_i, !rst_ni)

endmodule
