module lgs_ctrl_stats_prop
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input lgs_rx_drop_evt_t [  NumPorts-1:0] rx_drop_evt_i,
    input lgs_perr_evt_t                     perr_evt_i,
    input lgs_tx_drop_evt_t [  NumPorts-1:0] tx_drop_evt_i,
    input lgs_ecc_sum_t     [NUM_STAGES-1:0] ecc_sum_i,

    input logic [AxilAddrW-1:0] wr_addr_i,
    input logic                 clear_i,
    input logic                 rd_valid_i,
    input logic [AxilAddrW-1:0] rd_addr_i
);

  localparam int unsigned SbeIndex = (RegEccSbe - RegRxDropBase) / 4;
  localparam int unsigned DbeIndex = (RegEccDbe - RegRxDropBase) / 4;

  logic                 wr_hit;
  logic                 rd_hit;
  logic [AxilDataW-1:0] rd_data;
  logic                 dbe_evt;

  lgs_ctrl_stats #(
      .NUM_STAGES(NUM_STAGES)
  ) u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_drop_evt_i(rx_drop_evt_i),
      .perr_evt_i   (perr_evt_i),
      .tx_drop_evt_i(tx_drop_evt_i),
      .ecc_sum_i    (ecc_sum_i),
      .wr_addr_i    (wr_addr_i),
      .wr_hit_o     (wr_hit),
      .clear_i      (clear_i),
      .rd_valid_i   (rd_valid_i),
      .rd_addr_i    (rd_addr_i),
      .rd_hit_o     (rd_hit),
      .rd_data_o    (rd_data),
      .dbe_evt_o    (dbe_evt)
  );

  lgs_ctrl_stats_sva #(
      .NUM_STAGES(NUM_STAGES)
  ) u_sva (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ecc_sum_i (ecc_sum_i),
      .wr_addr_i (wr_addr_i),
      .clear_i   (clear_i),
      .rd_valid_i(rd_valid_i),
      .rd_addr_i (rd_addr_i),
      .rd_data_i (rd_data)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // a stage flags a location exactly when it counts a double-bit error
  // (DbeValid_A of lgs_stage_ecc)
  always_comb begin
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      assume (ecc_sum_i[s].dbe_valid == (ecc_sum_i[s].dbe != '0));
    end
  end

  // inductive strengthening
  always_comb begin
    if (rst_ni) begin
      assert (u_stats.inc_q[SbeIndex] == u_sva.sbe_pending_q);
      assert (u_stats.inc_q[DbeIndex] == u_sva.dbe_pending_q);
      assert (u_stats.cnt_q[SbeIndex] == u_sva.sbe_q);
      assert (u_stats.cnt_q[DbeIndex] == u_sva.dbe_q);
      assert (u_stats.loc_evt_q == u_sva.loc_pending_q);
      assert (u_stats.loc_q == u_sva.loc_q);
    end
  end

  logic unused;
  assign unused = ^{wr_hit, rd_hit, dbe_evt};

endmodule
