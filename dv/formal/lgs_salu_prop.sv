module lgs_salu_prop
  import lgs_pkg::*;
  import lgs_salu_pkg::*;
#(
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StageW-1:0] stage_i,
    input logic              array_i,

    input lgs_cfg_wr_t cfg_i,
    input lgs_commit_t commit_i,

    input logic                                req_valid_i,
    input logic                                req_epoch_i,
    input logic [SaluProgW-1:0]                req_prog_i,
    input logic [   IndexW-1:0]                req_index_i,
    input logic [          1:0][SaluHalfW-1:0] req_opnd_i,

    input logic                         ctl_valid_i,
    input lgs_ctrl_op_e                 ctl_op_i,
    input logic         [   IndexW-1:0] ctl_index_i,
    input logic         [SaluWordW-1:0] ctl_wdata_i
);

  logic                         commit_busy;
  logic                         out_valid;
  logic         [SaluHalfW-1:0] out_value;
  logic                         ctl_rvalid;
  logic         [SaluWordW-1:0] ctl_rdata;
  lgs_status_e                  ctl_status;
  lgs_ecc_evt_t                 ecc_evt;
  logic                         init_done;

  lgs_salu #(
      .DEPTH(DEPTH)
  ) u_salu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (stage_i),
      .array_i      (array_i),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .commit_busy_o(commit_busy),
      .req_valid_i  (req_valid_i),
      .req_epoch_i  (req_epoch_i),
      .req_prog_i   (req_prog_i),
      .req_index_i  (req_index_i),
      .req_opnd_i   (req_opnd_i),
      .out_valid_o  (out_valid),
      .out_value_o  (out_value),
      .ctl_valid_i  (ctl_valid_i),
      .ctl_op_i     (ctl_op_i),
      .ctl_index_i  (ctl_index_i),
      .ctl_wdata_i  (ctl_wdata_i),
      .ctl_rvalid_o (ctl_rvalid),
      .ctl_rdata_o  (ctl_rdata),
      .ctl_status_o (ctl_status),
      .ecc_evt_o    (ecc_evt),
      .init_done_o  (init_done)
  );

  lgs_salu_sva #(
      .DEPTH(DEPTH)
  ) u_sva (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_index_i (req_index_i),
      .req_opnd_i  (req_opnd_i),
      .req_prog_i  (u_salu.s0_op.prog),
      .ctl_valid_i (ctl_valid_i),
      .ctl_op_i    (ctl_op_i),
      .ctl_index_i (ctl_index_i),
      .ctl_wdata_i (ctl_wdata_i),
      .out_valid_i (out_valid),
      .out_value_i (out_value),
      .ctl_rvalid_i(ctl_rvalid),
      .ctl_rdata_i (ctl_rdata),
      .ctl_status_i(ctl_status),
      .ecc_evt_i   (ecc_evt)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // one access per cycle, none before the sweep ends, and only the stateful
  // operations (ReqCtlExclusive_A, ReqBeforeInit_A and CtlOpKnown_A)
  always_comb begin
    if (rst_ni) begin
      assume (!(req_valid_i && ctl_valid_i));
      assume (init_done || !(req_valid_i || ctl_valid_i));
      assume (!ctl_valid_i || ctl_op_i inside {CtrlRegRead, CtrlRegWrite, CtrlScrub});
    end
  end

  // tracked value one and two cycles back, the values after the operations
  // now in s2 and in s3
  lgs_salu_word_t after_s2_q;
  lgs_salu_word_t after_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_s2_q <= '0;
      after_s3_q <= '0;
    end else begin
      after_s2_q <= u_sva.shadow_q;
      after_s3_q <= after_s2_q;
    end
  end

  // induction strengthening on the pipeline registers
  logic [SaluCodeW-1:0] after_s3_code;
  logic [SaluCodeW-1:0] zero_code;
  logic                 tracking;
  logic                 s1_hit;
  logic                 s2_hit;
  logic                 s3_hit;
  logic                 s4_hit;

  lgs_secded_enc #(
      .DATA_W(SaluWordW)
  ) u_enc (
      .data_i(after_s3_q),
      .code_o(after_s3_code)
  );

  lgs_secded_enc #(
      .DATA_W(SaluWordW)
  ) u_zero_enc (
      .data_i('0),
      .code_o(zero_code)
  );

  // the operation now in s1 applied to the value before it
  lgs_salu_word_t                 s1_new;
  logic           [SaluHalfW-1:0] s1_out;

  lgs_salu_alu u_s1_alu (
      .prog_i  (u_salu.s1_q.prog),
      .opnd_i  (u_salu.s1_q.opnd),
      .old_i   (after_s2_q),
      .new_o   (s1_new),
      .out_o   (s1_out),
      .modify_o()
  );

  assign tracking = u_sva.tracking_q;
  assign s1_hit = tracking && u_salu.s1_q.valid && u_salu.s1_q.index == SaluIndexW'(u_sva.tracked_q);
  assign s2_hit = tracking && u_salu.s2_q.valid && u_salu.s2_q.index == SaluIndexW'(u_sva.tracked_q);
  assign s3_hit = tracking && u_salu.s3_q.valid && u_salu.s3_q.index == SaluIndexW'(u_sva.tracked_q);
  assign s4_hit = tracking && u_salu.s4_q.valid && u_salu.s4_q.index == SaluIndexW'(u_sva.tracked_q);

  always_comb begin
    if (rst_ni) begin
      assert (!u_sva.lost_q);
      assert (!u_sva.lost);
      assert (!tracking || init_done);
      assert (u_salu.s1_q.index < SaluIndexW'(DEPTH));
      assert (u_salu.s2_q.index < SaluIndexW'(DEPTH));
      assert (u_salu.s3_q.index < SaluIndexW'(DEPTH));
      assert (u_salu.s4_q.index < SaluIndexW'(DEPTH));
      assert (tracking || !(u_salu.s1_q.valid || u_salu.s2_q.valid || u_salu.s3_q.valid ||
                            u_salu.s4_q.valid));
      assert (tracking || !(out_valid || ctl_rvalid));
      assert (!u_salu.s1_q.pkt || u_salu.s1_q.valid);
      assert (!u_salu.s2_q.pkt || u_salu.s2_q.valid);
      assert (tracking || (u_sva.shadow_q == '0 && after_s2_q == '0 && after_s3_q == '0));
      assert (u_sva.exp_pkt_q[0] == (s1_hit && u_salu.s1_q.pkt));
      assert (u_sva.exp_ctl_q[0] == (s1_hit && !u_salu.s1_q.pkt));
      assert (u_sva.exp_pkt_q[1] == (s2_hit && u_salu.s2_q.pkt));
      assert (u_sva.exp_ctl_q[1] == (s2_hit && !u_salu.s2_q.pkt));
      assert (!u_sva.exp_pkt_q[2] || (out_valid && out_value == u_sva.exp_out_q[2]));
      assert (!u_sva.exp_ctl_q[2] || (ctl_rvalid && ctl_status == StOk &&
                                      ctl_rdata == u_sva.exp_word_q[2]));
      assert (!(s1_hit && u_salu.s1_q.pkt) || (u_sva.exp_out_q[0] == s1_out &&
                                               u_sva.shadow_q == s1_new));
      assert (!(s1_hit && !u_salu.s1_q.pkt) || u_sva.shadow_q == ((u_salu.s1_q.op == CtrlRegWrite) ?
                                                                 u_salu.s1_q.wdata : after_s2_q));
      assert (!(s1_hit && !u_salu.s1_q.pkt) ||
              u_salu.s1_q.op inside {CtrlRegRead, CtrlRegWrite, CtrlScrub});
      assert (!tracking || s1_hit || u_sva.shadow_q == after_s2_q);
      assert (!tracking || s2_hit || after_s2_q == after_s3_q);
      assert (!u_sva.exp_pkt_q[1] || u_salu.alu_out == u_sva.exp_out_q[1]);
      assert (!s2_hit || u_salu.s2_fwd.word == after_s2_q);
      assert (!s2_hit || (u_salu.s2_old.word == after_s3_q && !u_salu.s2_old.dbe));
      assert (!(s2_hit && !u_salu.s2_near_q) || (u_salu.s2_base_q.word == after_s3_q &&
                                                !u_salu.s2_base_q.dbe));
      assert (!s2_hit || u_sva.exp_word_q[1] == after_s3_q);
      assert (!s1_hit || u_sva.exp_word_q[0] == after_s2_q);
      assert (!s3_hit || (u_salu.s3_q.word == after_s3_q && !u_salu.s3_q.dbe));
      assert (!(!s3_hit && s4_hit) || (u_salu.s4_q.word == after_s3_q && !u_salu.s4_q.dbe));
      assert (!(s1_hit && !s3_hit && !s4_hit) || u_salu.u_ram.rdata_q == after_s3_code);
      assert (!(tracking && !(s3_hit && u_salu.s3_q.we)) ||
              u_salu.u_ram.mem_q[u_sva.tracked_q] == after_s3_code);
      for (int unsigned a = 0; a < DEPTH; a++) begin
        if (!tracking && (init_done || IndexW'(a) < u_salu.sweep_index_q)) begin
          assert (u_salu.u_ram.mem_q[a] == zero_code);
        end
      end
    end
  end

endmodule
