module lgs_common_tb (
  input  logic         clk_i,
  input  logic         rst_ni,

  // crc
  input  logic [511:0] crc_data_i,
  input  logic [31:0]  crc_seed_i,
  output logic [31:0]  crc16_o,
  output logic [31:0]  crc64_o,

  // secded
  input  logic [168:0] ecc_data_i,
  input  logic [177:0] ecc_flip_i,
  output logic [168:0] ecc_data_o,
  output logic         ecc_sbe_o,
  output logic         ecc_dbe_o,

  // fifo
  input  logic         fifo_push_i,
  input  logic [15:0]  fifo_wdata_i,
  output logic         fifo_full_o,
  input  logic         fifo_pop_i,
  output logic [15:0]  fifo_rdata_o,
  output logic         fifo_empty_o,
  output logic [3:0]   fifo_count_o,

  // arbiter
  input  logic [3:0]   arb_req_i,
  input  logic         arb_advance_i,
  output logic [3:0]   arb_gnt_o,

  // reset tree
  output logic       rst_sync_o,
  output logic [2:0] rst_unit_o
);

  logic [177:0] code;
  logic [1:0]   arb_idx;

  lgs_crc32 #(
    .BYTES(16)
  ) u_crc16 (
    .data_i(crc_data_i[127:0]),
    .seed_i(crc_seed_i),
    .crc_o (crc16_o)
  );

  lgs_crc32 #(
    .BYTES(64)
  ) u_crc64 (
    .data_i(crc_data_i),
    .seed_i(crc_seed_i),
    .crc_o (crc64_o)
  );

  lgs_secded_enc #(
    .DATA_W(169)
  ) u_enc (
    .data_i(ecc_data_i),
    .code_o(code)
  );

  lgs_secded_dec #(
    .DATA_W(169)
  ) u_dec (
    .code_i(code ^ ecc_flip_i),
    .data_o(ecc_data_o),
    .sbe_o (ecc_sbe_o),
    .dbe_o (ecc_dbe_o)
  );

  lgs_fifo #(
    .WIDTH(16),
    .DEPTH(8)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (fifo_push_i),
    .wdata_i(fifo_wdata_i),
    .full_o (fifo_full_o),
    .pop_i  (fifo_pop_i),
    .rdata_o(fifo_rdata_o),
    .empty_o(fifo_empty_o),
    .count_o(fifo_count_o)
  );

  lgs_rr_arb #(
    .N(4)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req_i),
    .advance_i(arb_advance_i),
    .gnt_o    (arb_gnt_o),
    .gnt_idx_o(arb_idx)
  );

  lgs_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_o)
  );

  for (genvar i = 0; i < 3; i++) begin : g_rst_stage
    lgs_rst_stage u_rst_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_ni(rst_sync_o),
      .rst_no    (rst_unit_o[i])
    );
  end

endmodule
