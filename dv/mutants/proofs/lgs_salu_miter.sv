module lgs_salu_miter
  import lgs_pkg::*;
  import lgs_salu_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StageW-1:0] stage_i,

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

  typedef struct packed {
    logic                 commit_busy;
    logic                 out_valid;
    logic [SaluHalfW-1:0] out_value;
    logic                 ctl_rvalid;
    logic [SaluWordW-1:0] ctl_rdata;
    lgs_status_e          ctl_status;
    lgs_ecc_evt_t         ecc_evt;
    logic                 init_done;
  } ports_t;

  ports_t orig;
  ports_t mutant;

  lgs_salu #(
      .ARRAY(0),
      .DEPTH(DEPTH)
  ) u_orig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (stage_i),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .commit_busy_o(orig.commit_busy),
      .req_valid_i  (req_valid_i),
      .req_epoch_i  (req_epoch_i),
      .req_prog_i   (req_prog_i),
      .req_index_i  (req_index_i),
      .req_opnd_i   (req_opnd_i),
      .out_valid_o  (orig.out_valid),
      .out_value_o  (orig.out_value),
      .ctl_valid_i  (ctl_valid_i),
      .ctl_op_i     (ctl_op_i),
      .ctl_index_i  (ctl_index_i),
      .ctl_wdata_i  (ctl_wdata_i),
      .ctl_rvalid_o (orig.ctl_rvalid),
      .ctl_rdata_o  (orig.ctl_rdata),
      .ctl_status_o (orig.ctl_status),
      .ecc_evt_o    (orig.ecc_evt),
      .init_done_o  (orig.init_done)
  );

  lgs_salu_mutant #(
      .ARRAY(0),
      .DEPTH(DEPTH)
  ) u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (stage_i),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .commit_busy_o(mutant.commit_busy),
      .req_valid_i  (req_valid_i),
      .req_epoch_i  (req_epoch_i),
      .req_prog_i   (req_prog_i),
      .req_index_i  (req_index_i),
      .req_opnd_i   (req_opnd_i),
      .out_valid_o  (mutant.out_valid),
      .out_value_o  (mutant.out_value),
      .ctl_valid_i  (ctl_valid_i),
      .ctl_op_i     (ctl_op_i),
      .ctl_index_i  (ctl_index_i),
      .ctl_wdata_i  (ctl_wdata_i),
      .ctl_rvalid_o (mutant.ctl_rvalid),
      .ctl_rdata_o  (mutant.ctl_rdata),
      .ctl_status_o (mutant.ctl_status),
      .ecc_evt_o    (mutant.ecc_evt),
      .init_done_o  (mutant.init_done)
  );

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The ram is not reset, so both copies start from the same contents. The
  // mutant does not touch the ram, so this pairs equal power-up states.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      for (int unsigned a = 0; a < DEPTH; a++) begin
        assume (u_orig.u_ram.mem_q[a] == u_mutant.u_ram.mem_q[a]);
      end
      assume (u_orig.u_ram.rdata_q == u_mutant.u_ram.rdata_q);
    end
  end

  // Every output is compared, out_value_o only while out_valid_o, because the
  // action unit writes the value into the vector only while it is valid.
  always_comb begin
    assert (orig.commit_busy == mutant.commit_busy);
    assert (orig.out_valid == mutant.out_valid);
    if (orig.out_valid) begin
      assert (orig.out_value == mutant.out_value);
    end
    assert (orig.ctl_rvalid == mutant.ctl_rvalid);
    assert (orig.ctl_rdata == mutant.ctl_rdata);
    assert (orig.ctl_status == mutant.ctl_status);
    assert (orig.ecc_evt == mutant.ecc_evt);
    assert (orig.init_done == mutant.init_done);
  end

  // inductive strengthening, every other register is equal
  always_comb begin
    assert (u_orig.shadow_q == u_mutant.shadow_q);
    assert (u_orig.bank_q == u_mutant.bank_q);
    assert (u_orig.load_q == u_mutant.load_q);
    assert (u_orig.load_bank_q == u_mutant.load_bank_q);
    assert (u_orig.init_done_q == u_mutant.init_done_q);
    assert (u_orig.sweep_index_q == u_mutant.sweep_index_q);
    assert (u_orig.s1_q == u_mutant.s1_q);
    assert (u_orig.s2_q == u_mutant.s2_q);
    assert (u_orig.s2_base_q == u_mutant.s2_base_q);
    assert (u_orig.s2_near_q == u_mutant.s2_near_q);
    assert (u_orig.s3_q == u_mutant.s3_q);
    assert (u_orig.s4_q == u_mutant.s4_q);
    assert (u_orig.u_ram.rdata_q == u_mutant.u_ram.rdata_q);
    for (int unsigned a = 0; a < DEPTH; a++) begin
      assert (u_orig.u_ram.mem_q[a] == u_mutant.u_ram.mem_q[a]);
    end
  end

endmodule
