module lgs_deparse_tb
  import lgs_pkg::*;
#(
    parameter int unsigned NUM_STAGES = NumStagesDefault
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic [                $bits(lgs_slot_t)-1:0] slot_i,
    input  logic [              $bits(lgs_cfg_wr_t)-1:0] cfg_i,
    input  logic [              $bits(lgs_commit_t)-1:0] commit_i,
    output logic                                         commit_busy_o,
    output logic [                         NumPorts-1:0] pay_req_o,
    output logic [                NumPorts*BufAddrW-1:0] pay_addr_o,
    input  logic [                NumPorts*BufBanks-1:0] pay_allow_i,
    input  logic [                         NumPorts-1:0] pay_rvalid_i,
    input  logic [                NumPorts*BufWordW-1:0] pay_rdata_i,
    output logic [                         NumPorts-1:0] free_valid_o,
    output logic [            NumPorts*(BufAddrW+1)-1:0] free_blocks_o,
    output logic [                         NumPorts-1:0] credit_return_o,
    output logic [               NumPorts*AxisDataW-1:0] tx_tdata_o,
    output logic [               NumPorts*AxisKeepW-1:0] tx_tkeep_o,
    output logic [                         NumPorts-1:0] tx_tlast_o,
    output logic [                 NumPorts*TxUserW-1:0] tx_tuser_o,
    output logic [                         NumPorts-1:0] tx_tvalid_o,
    input  logic [                         NumPorts-1:0] tx_tready_i,
    output logic                                         retire_valid_o,
    output logic                                         retire_bank_o,
    output logic [            $bits(lgs_ctrl_rsp_t)-1:0] ctrl_rsp_o,
    output logic [NumPorts*$bits(lgs_tx_drop_evt_t)-1:0] drop_evt_o
);

  // the simulator can see a clock edge before the testbench drives reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  lgs_deparse #(
      .NUM_STAGES(NUM_STAGES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni && started),
      .slot_i         (slot_i),
      .cfg_i          (cfg_i),
      .commit_i       (commit_i),
      .commit_busy_o  (commit_busy_o),
      .pay_req_o      (pay_req_o),
      .pay_addr_o     (pay_addr_o),
      .pay_allow_i    (pay_allow_i),
      .pay_rvalid_i   (pay_rvalid_i),
      .pay_rdata_i    (pay_rdata_i),
      .free_valid_o   (free_valid_o),
      .free_blocks_o  (free_blocks_o),
      .credit_return_o(credit_return_o),
      .tx_tdata_o     (tx_tdata_o),
      .tx_tkeep_o     (tx_tkeep_o),
      .tx_tlast_o     (tx_tlast_o),
      .tx_tuser_o     (tx_tuser_o),
      .tx_tvalid_o    (tx_tvalid_o),
      .tx_tready_i    (tx_tready_i),
      .retire_valid_o (retire_valid_o),
      .retire_bank_o  (retire_bank_o),
      .ctrl_rsp_o     (ctrl_rsp_o),
      .drop_evt_o     (drop_evt_o)
  );

endmodule
