`include "lgs_assert.svh"

module lgs_salu
  import lgs_pkg::*;
  import lgs_salu_pkg::*;
#(
    parameter  int unsigned DEPTH  = SaluDepthDefault,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StageW-1:0] stage_i,
    input logic              array_i,

    // chunks arrive in order, so last is not needed, and epoch switches are the user's
    /* verilator lint_off UNUSEDSIGNAL */
    input  lgs_cfg_wr_t cfg_i,
    input  lgs_commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        commit_busy_o,

    input  logic                                req_valid_i,
    input  logic                                req_epoch_i,
    input  logic [SaluProgW-1:0]                req_prog_i,
    input  logic [   IndexW-1:0]                req_index_i,
    input  logic [          1:0][SaluHalfW-1:0] req_opnd_i,
    output logic                                out_valid_o,
    output logic [SaluHalfW-1:0]                out_value_o,

    input  logic                         ctl_valid_i,
    input  lgs_ctrl_op_e                 ctl_op_i,
    input  logic         [   IndexW-1:0] ctl_index_i,
    input  logic         [SaluWordW-1:0] ctl_wdata_i,
    output logic                         ctl_rvalid_o,
    output logic         [SaluWordW-1:0] ctl_rdata_o,
    output lgs_status_e                  ctl_status_o,

    output lgs_ecc_evt_t ecc_evt_o,
    output logic         init_done_o
);

  lgs_ecc_unit_e ecc_unit;

  assign ecc_unit = array_i ? EccSalu1 : EccSalu0;

  typedef struct packed {
    logic                      valid;
    logic                      pkt;
    lgs_ctrl_op_e              op;
    logic [SaluIndexW-1:0]     index;
    logic [1:0][SaluHalfW-1:0] opnd;
    logic [SaluWordW-1:0]      wdata;
    lgs_salu_prog_t            prog;
  } op_t;

  // configuration shadow and epoch banks
  lgs_salu_prog_t [           SaluPrograms-1:0]                   shadow_q;
  lgs_salu_prog_t [                        1:0][SaluPrograms-1:0] bank_q;
  logic                                                           load_q;
  logic                                                           load_bank_q;
  logic                                                           cfg_hit;
  logic           [              SaluProgW-1:0]                   cfg_prog;
  // chunk 2 is only partly used by the entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [SaluProgChunks*CfgDataW-1:0]                   cfg_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_hit = cfg_i.valid && (cfg_i.target == CfgSaluProgram) &&
                   (cfg_i.stage == stage_i) && (cfg_i.index[SaluProgW] == array_i);
  assign cfg_prog = cfg_i.index[SaluProgW-1:0];

  always_comb begin
    cfg_entry = (SaluProgChunks * CfgDataW)'(shadow_q[cfg_prog]);
    for (int unsigned c = 0; c < SaluProgChunks; c++) begin
      if (cfg_i.chunk == CfgChunkW'(c)) begin
        cfg_entry[c*CfgDataW+:CfgDataW] = cfg_i.data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q    <= '0;
      bank_q      <= '0;
      load_q      <= 1'b0;
      load_bank_q <= 1'b0;
    end else begin
      load_q      <= commit_i.load;
      load_bank_q <= commit_i.bank;
      if (cfg_hit) begin
        shadow_q[cfg_prog] <= cfg_entry[SaluProgEntryW-1:0];
      end
      if (load_q) begin
        bank_q[load_bank_q] <= shadow_q;
      end
    end
  end

  assign commit_busy_o = load_q;

  // initialization sweep
  logic              init_done_q;
  logic [IndexW-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q   <= 1'b0;
      sweep_index_q <= '0;
    end else if (!init_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == IndexW'(DEPTH - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // s0: request and ram read
  op_t                            s0_op;
  op_t                            s1_q;
  op_t                            s2_q;
  logic           [SaluCodeW-1:0] ram_rdata;
  logic           [SaluCodeW-1:0] ram_wdata;
  logic                           ram_we;
  logic           [   IndexW-1:0] ram_waddr;
  lgs_salu_word_t                 ram_wword;

  always_comb begin
    s0_op       = '0;
    s0_op.valid = req_valid_i || ctl_valid_i;
    s0_op.pkt   = req_valid_i;
    s0_op.op    = req_valid_i ? CtrlNop : ctl_op_i;
    s0_op.index = SaluIndexW'(req_valid_i ? req_index_i : ctl_index_i);
    s0_op.opnd  = req_opnd_i;
    s0_op.wdata = ctl_wdata_i;
    s0_op.prog  = bank_q[req_epoch_i][req_prog_i];
  end

  lgs_ram_1r1w #(
      .WIDTH(SaluCodeW),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (s0_op.valid),
      .raddr_i(IndexW'(s0_op.index)),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
    end else begin
      s1_q <= s0_op;
      s2_q <= s1_q;
    end
  end

  // s1: decode and far forwarding
  lgs_salu_word_t ram_word;
  logic           ram_sbe;
  logic           ram_dbe;
  lgs_salu_fwd_t  s3_q;
  lgs_salu_fwd_t  s4_q;
  // s5 is kept for the forwarding assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_salu_fwd_t  s5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lgs_salu_old_t  s1_base;
  lgs_salu_old_t  s2_base_q;
  logic           s1_near;
  logic           s2_near_q;

  lgs_secded_dec #(
      .DATA_W(SaluWordW)
  ) u_dec (
      .code_i(ram_rdata),
      .data_o(ram_word),
      .sbe_o (ram_sbe),
      .dbe_o (ram_dbe)
  );

  // the op now in s2 ends up in s3 next cycle, so it is forwarded late
  assign s1_near = s2_q.valid && (s2_q.index == s1_q.index);

  always_comb begin
    s1_base.word = ram_word;
    s1_base.sbe  = ram_sbe;
    s1_base.dbe  = ram_dbe;
    if (s3_q.valid && (s3_q.index == s1_q.index)) begin
      s1_base = '{word: s3_q.word, sbe: 1'b0, dbe: s3_q.dbe};
    end else if (s4_q.valid && (s4_q.index == s1_q.index)) begin
      s1_base = '{word: s4_q.word, sbe: 1'b0, dbe: s4_q.dbe};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_base_q <= '0;
      s2_near_q <= 1'b0;
    end else begin
      s2_base_q <= s1_base;
      s2_near_q <= s1_near;
    end
  end

  // s2: execute from the forwarded old value
  lgs_salu_old_t                  s2_old;
  lgs_salu_word_t                 alu_word;
  logic           [SaluHalfW-1:0] alu_out;
  logic                           alu_modify;
  lgs_salu_fwd_t                  s2_fwd;
  logic                           s2_is_write;

  assign s2_old = s2_near_q ? '{word: s3_q.word, sbe: 1'b0, dbe: s3_q.dbe} : s2_base_q;

  lgs_salu_alu u_alu (
      .prog_i  (s2_q.prog),
      .opnd_i  (s2_q.opnd),
      .old_i   (s2_old.word),
      .new_o   (alu_word),
      .out_o   (alu_out),
      .modify_o(alu_modify)
  );

  assign s2_is_write = !s2_q.pkt && (s2_q.op == CtrlRegWrite);

  always_comb begin
    s2_fwd.valid = s2_q.valid;
    s2_fwd.index = s2_q.index;
    s2_fwd.word  = s2_old.word;
    s2_fwd.dbe   = s2_old.dbe;
    s2_fwd.we    = s2_old.sbe && !s2_old.dbe;
    if (s2_is_write) begin
      s2_fwd.word = s2_q.wdata;
      s2_fwd.dbe  = 1'b0;
      s2_fwd.we   = 1'b1;
    end else if (s2_q.pkt && !s2_old.dbe) begin
      s2_fwd.word = alu_word;
      s2_fwd.we   = alu_modify || s2_old.sbe;
    end
  end

  // s3: write-back and results
  logic                         out_valid_q;
  logic         [SaluHalfW-1:0] out_value_q;
  logic                         ctl_rvalid_q;
  logic         [SaluWordW-1:0] ctl_rdata_q;
  lgs_status_e                  ctl_status_q;
  lgs_ecc_evt_t                 ecc_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q         <= '0;
      s4_q         <= '0;
      s5_q         <= '0;
      out_valid_q  <= 1'b0;
      out_value_q  <= '0;
      ctl_rvalid_q <= 1'b0;
      ctl_rdata_q  <= '0;
      ctl_status_q <= StOk;
      ecc_evt_q    <= '0;
    end else begin
      s3_q            <= s2_fwd;
      s4_q            <= s3_q;
      s5_q            <= s4_q;
      out_valid_q     <= s2_q.pkt;
      out_value_q     <= s2_old.dbe ? '0 : alu_out;
      ctl_rvalid_q    <= s2_q.valid && !s2_q.pkt;
      ctl_rdata_q     <= s2_old.dbe ? '0 : s2_old.word;
      ctl_status_q    <= s2_old.dbe ? StEccError : StOk;
      ecc_evt_q.valid <= s2_q.valid && (s2_old.sbe || s2_old.dbe);
      ecc_evt_q.dbe   <= s2_old.dbe;
      ecc_evt_q.unit  <= ecc_unit;
      ecc_evt_q.index <= 16'(s2_q.index);
    end
  end

  // the sweep owns the write port until init_done
  assign ram_we    = init_done_q ? (s3_q.valid && s3_q.we) : 1'b1;
  assign ram_waddr = init_done_q ? IndexW'(s3_q.index) : sweep_index_q;
  assign ram_wword = init_done_q ? s3_q.word : '0;

  lgs_secded_enc #(
      .DATA_W(SaluWordW)
  ) u_enc (
      .data_i(ram_wword),
      .code_o(ram_wdata)
  );

  assign out_valid_o  = out_valid_q;
  assign out_value_o  = out_value_q;
  assign ctl_rvalid_o = ctl_rvalid_q;
  assign ctl_rdata_o  = ctl_rdata_q;
  assign ctl_status_o = ctl_status_q;
  assign ecc_evt_o    = ecc_evt_q;

  // assertions
`ifndef SYNTHESIS
  logic s4_hit;
  logic s5_hit;
  logic s4_same;
  logic s5_same;

  assign s4_hit  = s4_q.valid && (s4_q.index == s2_q.index);
  assign s5_hit  = s5_q.valid && (s5_q.index == s2_q.index);
  assign s4_same = {s2_base_q.word, s2_base_q.dbe} == {s4_q.word, s4_q.dbe};
  assign s5_same = {s2_base_q.word, s2_base_q.dbe} == {s5_q.word, s5_q.dbe};

  logic [SaluLatency-1:0] req_hist_q;
  logic [SaluLatency-1:0] ctl_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hist_q <= '0;
      ctl_hist_q <= '0;
    end else begin
      req_hist_q <= {req_hist_q[SaluLatency-2:0], req_valid_i};
      ctl_hist_q <= {ctl_hist_q[SaluLatency-2:0], ctl_valid_i};
    end
  end
`endif

  `LGS_ASSERT_INIT(DepthRange_A, DEPTH >= 256 && DEPTH <= 16384 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT_NEVER(ReqCtlExclusive_A, req_valid_i && ctl_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ReqBeforeInit_A, (req_valid_i || ctl_valid_i) && !init_done_q, clk_i, !rst_ni)
  `LGS_ASSERT(CtlOpKnown_A, ctl_valid_i |-> ctl_op_i inside {CtrlRegRead, CtrlRegWrite, CtrlScrub},
              clk_i, !rst_ni)
  `LGS_ASSERT(OutLatency_A, out_valid_o == req_hist_q[SaluLatency-1], clk_i, !rst_ni)
  `LGS_ASSERT(CtlLatency_A, ctl_rvalid_o == ctl_hist_q[SaluLatency-1], clk_i, !rst_ni)
  `LGS_ASSERT(CommitBusyOne_A, commit_busy_o |=> !commit_busy_o || $past(commit_i.load), clk_i,
              !rst_ni)
  `LGS_ASSERT(NearForward_A, s2_q.valid |-> s2_near_q == (s3_q.valid && s3_q.index == s2_q.index),
              clk_i, !rst_ni)
  `LGS_ASSERT(FarForward4_A, s2_q.valid && !s2_near_q && s4_hit |-> s4_same, clk_i, !rst_ni)
  `LGS_ASSERT(FarForward5_A, s2_q.valid && !s2_near_q && !s4_hit && s5_hit |-> s5_same, clk_i,
              !rst_ni)
  `LGS_ASSERT_NEVER(WriteAfterDbe_A, s2_q.pkt && s2_old.dbe && s2_fwd.we, clk_i, !rst_ni)
  `LGS_COVER(ForwardNear_C, s2_q.pkt && s2_near_q, clk_i, !rst_ni)
  `LGS_COVER(ForwardFar4_C, s2_q.pkt && !s2_near_q && s4_hit, clk_i, !rst_ni)
  `LGS_COVER(ForwardFar5_C, s2_q.pkt && !s2_near_q && !s4_hit && s5_hit, clk_i, !rst_ni)
  `LGS_COVER(DbeForwarded_C, s2_q.pkt && s2_near_q && s3_q.dbe, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(OutValidKnown_A, out_valid_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(CtlValidKnown_A, ctl_rvalid_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(ArrayKnown_A, array_i, clk_i, !rst_ni)

endmodule
