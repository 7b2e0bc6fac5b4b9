`include "lgs_assert.svh"

module lgs_top
  import lgs_pkg::*;
#(
  parameter int unsigned NUM_STAGES = NumStagesDefault,
  parameter int unsigned EXACT_DEPTH = ExactDepthDefault,
  parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
  parameter int unsigned SALU_DEPTH = SaluDepthDefault
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // ingress streams
  input  logic         [NumPorts-1:0][AxisDataW-1:0] rx_tdata_i,
  input  logic         [NumPorts-1:0][AxisKeepW-1:0] rx_tkeep_i,
  input  logic         [NumPorts-1:0]                rx_tlast_i,
  input  lgs_rx_user_t [NumPorts-1:0]                rx_tuser_i,
  input  logic         [NumPorts-1:0]                rx_tvalid_i,
  output logic         [NumPorts-1:0]                rx_tready_o,

  // egress streams
  output logic         [NumPorts-1:0][AxisDataW-1:0] tx_tdata_o,
  output logic         [NumPorts-1:0][AxisKeepW-1:0] tx_tkeep_o,
  output logic         [NumPorts-1:0]                tx_tlast_o,
  output lgs_tx_user_t [NumPorts-1:0]                tx_tuser_o,
  output logic         [NumPorts-1:0]                tx_tvalid_o,
  input  logic         [NumPorts-1:0]                tx_tready_i,

  // control
  input  logic [AxilAddrW-1:0]   s_axil_awaddr_i,
  input  logic [2:0]             s_axil_awprot_i,
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AxilDataW-1:0]   s_axil_wdata_i,
  input  logic [AxilDataW/8-1:0] s_axil_wstrb_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  output logic [1:0]             s_axil_bresp_o,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  input  logic [AxilAddrW-1:0]   s_axil_araddr_i,
  input  logic [2:0]             s_axil_arprot_i,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  output logic [AxilDataW-1:0]   s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,

  output logic irq_o
);

  logic                           rst_sync_n;
  logic [           NumPorts-1:0] port_rst_n;
  logic                           parse_rst_n;
  logic [         NUM_STAGES-1:0] stage_rst_n;
  logic                           deparse_rst_n;
  logic                           ctrl_rst_n;
  logic [NumPorts+NUM_STAGES+2:0] unit_rst_n;

  // reset synchronizer
  lgs_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_n)
  );

  // Each unit takes its reset from a stage flop of its own, which is placed
  // next to the unit. The synchronizer releases every stage in the same
  // cycle, so all units leave reset together.
  lgs_rst_stage u_parse_rst (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .release_ni(rst_sync_n),
    .rst_no    (parse_rst_n)
  );

  lgs_rst_stage u_deparse_rst (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .release_ni(rst_sync_n),
    .rst_no    (deparse_rst_n)
  );

  lgs_rst_stage u_ctrl_rst (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .release_ni(rst_sync_n),
    .rst_no    (ctrl_rst_n)
  );

  assign unit_rst_n = {port_rst_n, parse_rst_n, stage_rst_n, deparse_rst_n, ctrl_rst_n};

  // control plane wiring
  logic                  ready;
  lgs_cfg_wr_t           cfg;
  lgs_commit_t           commit;
  logic                  epoch_bank;
  logic                  parse_commit_busy;
  logic                  deparse_commit_busy;
  logic [NUM_STAGES-1:0] stage_commit_busy;
  logic [NUM_STAGES-1:0] stage_init_done;
  logic                  admit_valid;
  logic                  admit_bank;
  logic                  retire_valid;
  logic                  retire_bank;
  logic                  ctrl_req_valid;
  logic                  ctrl_req_ready;
  lgs_ctrl_req_t         ctrl_req;
  lgs_ctrl_rsp_t         ctrl_rsp;
  logic [NUM_STAGES-1:0] tbl_req_valid;
  logic [NUM_STAGES-1:0] tbl_req_ready;
  lgs_tbl_req_t          tbl_req;
  lgs_tbl_rsp_t [NUM_STAGES-1:0] tbl_rsp;
  lgs_ecc_sum_t [NUM_STAGES-1:0] ecc_sum;
  lgs_rx_drop_evt_t [NumPorts-1:0] rx_drop_evt;
  lgs_tx_drop_evt_t [NumPorts-1:0] tx_drop_evt;
  lgs_perr_evt_t         perr_evt;

  // port buffer wiring
  lgs_frame_desc_t [NumPorts-1:0]               desc;
  logic [NumPorts-1:0]                          desc_valid;
  logic [NumPorts-1:0]                          desc_pop;
  logic [NumPorts-1:0]                          fetch_req;
  logic [NumPorts-1:0][BufAddrW-1:0]            fetch_addr;
  logic [NumPorts-1:0][BufBanks-1:0]            fetch_allow;
  logic [NumPorts-1:0]                          fetch_rvalid;
  logic [NumPorts-1:0][BufWordW-1:0]            fetch_rdata;
  logic [NumPorts-1:0]                          pay_req;
  logic [NumPorts-1:0][BufAddrW-1:0]            pay_addr;
  logic [NumPorts-1:0][BufBanks-1:0]            pay_allow;
  logic [NumPorts-1:0]                          pay_rvalid;
  logic [NumPorts-1:0][BufWordW-1:0]            pay_rdata;
  logic [NumPorts-1:0]                          free_valid;
  logic [NumPorts-1:0][BufAddrW:0]              free_blocks;
  logic [NumPorts-1:0]                          credit_return;

  // pipeline
  lgs_slot_t parse_slot;
  lgs_slot_t [NUM_STAGES:0] stage_slot;

  // ingress ports
  // A port registers the sweep end on its own, so its tready rises together with the
  // control ready.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    lgs_rst_stage u_port_in_rst (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_ni(rst_sync_n),
      .rst_no    (port_rst_n[p])
    );

    lgs_port_in u_port_in (
      .clk_i         (clk_i),
      .rst_ni        (port_rst_n[p]),
      .enable_i      (&stage_init_done),
      .rx_tdata_i    (rx_tdata_i[p]),
      .rx_tkeep_i    (rx_tkeep_i[p]),
      .rx_tlast_i    (rx_tlast_i[p]),
      .rx_tuser_i    (rx_tuser_i[p]),
      .rx_tvalid_i   (rx_tvalid_i[p]),
      .rx_tready_o   (rx_tready_o[p]),
      .desc_o        (desc[p]),
      .desc_valid_o  (desc_valid[p]),
      .desc_pop_i    (desc_pop[p]),
      .fetch_req_i   (fetch_req[p]),
      .fetch_addr_i  (fetch_addr[p]),
      .fetch_allow_o (fetch_allow[p]),
      .fetch_rvalid_o(fetch_rvalid[p]),
      .fetch_rdata_o (fetch_rdata[p]),
      .pay_req_i     (pay_req[p]),
      .pay_addr_i    (pay_addr[p]),
      .pay_allow_o   (pay_allow[p]),
      .pay_rvalid_o  (pay_rvalid[p]),
      .pay_rdata_o   (pay_rdata[p]),
      .free_valid_i  (free_valid[p]),
      .free_blocks_i (free_blocks[p]),
      .drop_evt_o    (rx_drop_evt[p])
    );
  end

  // parser
  lgs_parse #(
    .NUM_STAGES(NUM_STAGES)
  ) u_parse (
    .clk_i          (clk_i),
    .rst_ni         (parse_rst_n),
    .enable_i       (ready),
    .desc_i         (desc),
    .desc_valid_i   (desc_valid),
    .desc_pop_o     (desc_pop),
    .fetch_req_o    (fetch_req),
    .fetch_addr_o   (fetch_addr),
    .fetch_allow_i  (fetch_allow),
    .fetch_rvalid_i (fetch_rvalid),
    .fetch_rdata_i  (fetch_rdata),
    .credit_return_i(credit_return),
    .cfg_i          (cfg),
    .commit_i       (commit),
    .commit_busy_o  (parse_commit_busy),
    .epoch_i        (epoch_bank),
    .admit_valid_o  (admit_valid),
    .admit_bank_o   (admit_bank),
    .ctrl_req_valid_i(ctrl_req_valid),
    .ctrl_req_i     (ctrl_req),
    .ctrl_req_ready_o(ctrl_req_ready),
    .slot_o         (parse_slot),
    .perr_evt_o     (perr_evt)
  );

  assign stage_slot[0] = parse_slot;

  // match-action stages
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    lgs_rst_stage u_stage_rst (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_ni(rst_sync_n),
      .rst_no    (stage_rst_n[s])
    );

    lgs_stage #(
      .EXACT_DEPTH (EXACT_DEPTH),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
    ) u_stage (
      .clk_i          (clk_i),
      .rst_ni         (stage_rst_n[s]),
      .stage_i        (StageW'(s)),
      .slot_i         (stage_slot[s]),
      .slot_o         (stage_slot[s+1]),
      .cfg_i          (cfg),
      .commit_i       (commit),
      .commit_busy_o  (stage_commit_busy[s]),
      .tbl_req_valid_i(tbl_req_valid[s]),
      .tbl_req_i      (tbl_req),
      .tbl_req_ready_o(tbl_req_ready[s]),
      .tbl_rsp_o      (tbl_rsp[s]),
      .ecc_sum_o      (ecc_sum[s]),
      .init_done_o    (stage_init_done[s])
    );
  end

  // deparser and egress
  lgs_deparse #(
    .NUM_STAGES(NUM_STAGES)
  ) u_deparse (
    .clk_i          (clk_i),
    .rst_ni         (deparse_rst_n),
    .slot_i         (stage_slot[NUM_STAGES]),
    .cfg_i          (cfg),
    .commit_i       (commit),
    .commit_busy_o  (deparse_commit_busy),
    .pay_req_o      (pay_req),
    .pay_addr_o     (pay_addr),
    .pay_allow_i    (pay_allow),
    .pay_rvalid_i   (pay_rvalid),
    .pay_rdata_i    (pay_rdata),
    .free_valid_o   (free_valid),
    .free_blocks_o  (free_blocks),
    .credit_return_o(credit_return),
    .tx_tdata_o     (tx_tdata_o),
    .tx_tkeep_o     (tx_tkeep_o),
    .tx_tlast_o     (tx_tlast_o),
    .tx_tuser_o     (tx_tuser_o),
    .tx_tvalid_o    (tx_tvalid_o),
    .tx_tready_i    (tx_tready_i),
    .retire_valid_o (retire_valid),
    .retire_bank_o  (retire_bank),
    .ctrl_rsp_o     (ctrl_rsp),
    .drop_evt_o     (tx_drop_evt)
  );

  // control plane
  lgs_ctrl #(
    .NUM_STAGES  (NUM_STAGES),
    .EXACT_DEPTH (EXACT_DEPTH),
    .TCAM_ENTRIES(TCAM_ENTRIES),
    .SALU_DEPTH  (SALU_DEPTH)
  ) u_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (ctrl_rst_n),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .irq_o           (irq_o),
    .init_done_i     (&stage_init_done),
    .ready_o         (ready),
    .cfg_o           (cfg),
    .commit_o        (commit),
    .commit_busy_i   (parse_commit_busy | deparse_commit_busy | (|stage_commit_busy)),
    .epoch_bank_o    (epoch_bank),
    .admit_valid_i   (admit_valid),
    .admit_bank_i    (admit_bank),
    .retire_valid_i  (retire_valid),
    .retire_bank_i   (retire_bank),
    .ctrl_req_valid_o(ctrl_req_valid),
    .ctrl_req_o      (ctrl_req),
    .ctrl_req_ready_i(ctrl_req_ready),
    .ctrl_rsp_i      (ctrl_rsp),
    .tbl_req_valid_o (tbl_req_valid),
    .tbl_req_o       (tbl_req),
    .tbl_req_ready_i (tbl_req_ready),
    .tbl_rsp_i       (tbl_rsp),
    .rx_drop_evt_i   (rx_drop_evt),
    .perr_evt_i      (perr_evt),
    .tx_drop_evt_i   (tx_drop_evt),
    .ecc_sum_i       (ecc_sum)
  );

  `LGS_ASSERT(NoRxAcceptInReset_A, !ready |-> rx_tready_o == '0, clk_i,
              !(ctrl_rst_n && &port_rst_n))
  `LGS_ASSERT(UnitResetsTogether_A, unit_rst_n == '0 || unit_rst_n == '1, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(StagesInRange_A, NUM_STAGES >= 1 && NUM_STAGES <= MaxStages)

endmodule
