`include "lgs_assert.svh"

module lgs_parse_tb
  import lgs_pkg::*;
(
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
    input  lgs_commit_t commit_i,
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

  // the parser is clocked only once reset has been seen, because the first evaluation of
  // the model can show a clock edge while every input and register is still random
  logic armed = 1'b0;
  logic dut_clk;

  always @(posedge clk_i) begin
    if (!rst_ni) armed <= 1'b1;
  end

  assign dut_clk = clk_i & armed;

  lgs_parse u_parse (
      .clk_i           (dut_clk),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .desc_i          (desc_i),
      .desc_valid_i    (desc_valid_i),
      .desc_pop_o      (desc_pop_o),
      .fetch_req_o     (fetch_req_o),
      .fetch_addr_o    (fetch_addr_o),
      .fetch_allow_i   (fetch_allow_i),
      .fetch_rvalid_i  (fetch_rvalid_i),
      .fetch_rdata_i   (fetch_rdata_i),
      .credit_return_i (credit_return_i),
      .cfg_i           (cfg_i),
      .commit_i        (commit_i),
      .commit_busy_o   (commit_busy_o),
      .epoch_i         (epoch_i),
      .admit_valid_o   (admit_valid_o),
      .admit_bank_o    (admit_bank_o),
      .ctrl_req_valid_i(ctrl_req_valid_i),
      .ctrl_req_i      (ctrl_req_i),
      .ctrl_req_ready_o(ctrl_req_ready_o),
      .slot_o          (slot_o),
      .perr_evt_o      (perr_evt_o)
  );

endmodule
