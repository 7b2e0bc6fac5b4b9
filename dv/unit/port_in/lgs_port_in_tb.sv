module lgs_port_in_tb
  import lgs_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    input  logic [         AxisDataW-1:0] rx_tdata_i,
    input  logic [         AxisKeepW-1:0] rx_tkeep_i,
    input  logic                          rx_tlast_i,
    input  logic [                   1:0] rx_tuser_i,
    input  logic                          rx_tvalid_i,
    output logic                          rx_tready_o,
    output logic [FrameLenW+BufAddrW-1:0] desc_o,
    output logic                          desc_valid_o,
    input  logic                          desc_pop_i,
    input  logic                          fetch_req_i,
    input  logic [          BufAddrW-1:0] fetch_addr_i,
    output logic [          BufBanks-1:0] fetch_allow_o,
    output logic                          fetch_rvalid_o,
    output logic [          BufWordW-1:0] fetch_rdata_o,
    input  logic                          pay_req_i,
    input  logic [          BufAddrW-1:0] pay_addr_i,
    output logic [          BufBanks-1:0] pay_allow_o,
    output logic                          pay_rvalid_o,
    output logic [          BufWordW-1:0] pay_rdata_o,
    input  logic                          free_valid_i,
    input  logic [            BufAddrW:0] free_blocks_i,
    output logic [                   3:0] drop_evt_o
);

  // the simulator can see a clock edge before the testbench drives reset
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  lgs_port_in u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni && started),
      .enable_i      (enable_i),
      .rx_tdata_i    (rx_tdata_i),
      .rx_tkeep_i    (rx_tkeep_i),
      .rx_tlast_i    (rx_tlast_i),
      .rx_tuser_i    (rx_tuser_i),
      .rx_tvalid_i   (rx_tvalid_i),
      .rx_tready_o   (rx_tready_o),
      .desc_o        (desc_o),
      .desc_valid_o  (desc_valid_o),
      .desc_pop_i    (desc_pop_i),
      .fetch_req_i   (fetch_req_i),
      .fetch_addr_i  (fetch_addr_i),
      .fetch_allow_o (fetch_allow_o),
      .fetch_rvalid_o(fetch_rvalid_o),
      .fetch_rdata_o (fetch_rdata_o),
      .pay_req_i     (pay_req_i),
      .pay_addr_i    (pay_addr_i),
      .pay_allow_o   (pay_allow_o),
      .pay_rvalid_o  (pay_rvalid_o),
      .pay_rdata_o   (pay_rdata_o),
      .free_valid_i  (free_valid_i),
      .free_blocks_i (free_blocks_i),
      .drop_evt_o    (drop_evt_o)
  );

endmodule
