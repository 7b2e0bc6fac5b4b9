module lgs_salu_masked
  import lgs_pkg::*;
  import lgs_salu_pkg::*;
#(
    parameter  int unsigned ARRAY  = 0,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic         [         StageW-1:0]  stage_i,
    input  lgs_cfg_wr_t                         cfg_i,
    input  lgs_commit_t                         commit_i,
    output logic                                commit_busy_o,
    input  logic                                req_valid_i,
    input  logic                                req_epoch_i,
    input  logic         [      SaluProgW-1:0]  req_prog_i,
    input  logic         [         IndexW-1:0]  req_index_i,
    input  logic         [1:0][SaluHalfW-1:0]   req_opnd_i,
    output logic                                out_valid_o,
    output logic         [      SaluHalfW-1:0]  out_value_o,
    input  logic                                ctl_valid_i,
    input  lgs_ctrl_op_e                        ctl_op_i,
    input  logic         [         IndexW-1:0]  ctl_index_i,
    input  logic         [      SaluWordW-1:0]  ctl_wdata_i,
    output logic                                ctl_rvalid_o,
    output logic         [      SaluWordW-1:0]  ctl_rdata_o,
    output lgs_status_e                         ctl_status_o,
    output lgs_ecc_evt_t                        ecc_evt_o,
    output logic                                init_done_o
);

  logic [SaluHalfW-1:0] out_value;

  lgs_salu #(
      .ARRAY(ARRAY),
      .DEPTH(DEPTH)
  ) u_salu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (stage_i),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .commit_busy_o(commit_busy_o),
      .req_valid_i  (req_valid_i),
      .req_epoch_i  (req_epoch_i),
      .req_prog_i   (req_prog_i),
      .req_index_i  (req_index_i),
      .req_opnd_i   (req_opnd_i),
      .out_valid_o  (out_valid_o),
      .out_value_o  (out_value),
      .ctl_valid_i  (ctl_valid_i),
      .ctl_op_i     (ctl_op_i),
      .ctl_index_i  (ctl_index_i),
      .ctl_wdata_i  (ctl_wdata_i),
      .ctl_rvalid_o (ctl_rvalid_o),
      .ctl_rdata_o  (ctl_rdata_o),
      .ctl_status_o (ctl_status_o),
      .ecc_evt_o    (ecc_evt_o),
      .init_done_o  (init_done_o)
  );

  // the value is defined only while its valid is asserted
  assign out_value_o = out_valid_o ? out_value : '0;

endmodule
