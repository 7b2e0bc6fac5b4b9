`include "lgs_assert.svh"

module lgs_exact
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
  import lgs_stage_pkg::EccExactPorts;
#(
    parameter int unsigned DEPTH = ExactDepthDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [StageW-1:0] stage_i,

    input logic                 lkp_valid_i,
    input logic [ExactKeyW-1:0] lkp_key_i,
    input logic [         31:0] lkp_crc_a_i,
    input logic [         31:0] lkp_crc_b_i,

    output logic                   res_valid_o,
    output logic                   res_hit_o,
    output logic                   res_dbe_o,
    output logic [ ActionIdxW-1:0] res_action_o,
    output logic [ActionDataW-1:0] res_data_o,

    output logic [31:0] seed_a_o,
    output logic [31:0] seed_b_o,

    input  logic         tbl_req_valid_i,
    input  lgs_tbl_req_t tbl_req_i,
    output logic         tbl_req_ready_o,
    output lgs_tbl_rsp_t tbl_rsp_o,

    input logic        scrub_valid_i,
    // the scrub index wraps at the depth, so its upper bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] scrub_index_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output lgs_ecc_evt_t [EccExactPorts-1:0] ecc_evt_o,
    output logic                             init_done_o
);

  localparam int unsigned IdxW = $clog2(DEPTH);
  localparam int unsigned InsertBound = 64;
  localparam int unsigned WaitW = $clog2(InsertBound + 2);

  logic a_re;
  logic [NumWays-1:0][IdxW-1:0] a_addr;
  logic [NumWays-1:0][EntryCodeW-1:0] a_rdata;
  logic [NumWays-1:0] b_req;
  logic [NumWays-1:0] b_we;
  logic [NumWays-1:0][IdxW-1:0] b_addr;
  logic [NumWays-1:0][EntryCodeW-1:0] b_wdata;
  logic [NumWays-1:0][EntryCodeW-1:0] b_rdata;

  logic [NumWays-1:0] eng_req;
  logic [NumWays-1:0] eng_we;
  logic [NumWays-1:0][IdxW-1:0] eng_addr;
  lgs_exact_entry_t [NumWays-1:0] eng_entry;

  logic [NumWays-1:0] rep_read;
  lgs_exact_entry_t [NumWays-1:0] rep_entry;
  logic [NumWays-1:0] rep_sbe;
  logic [NumWays-1:0] rep_dbe;
  lgs_exact_err_t [NumWays-1:0] rep_err;
  logic [NumWays-1:0] scrub_quiet;
  lgs_exact_err_t [NumWays-1:0] scrub_err;

  logic scrub_valid;
  logic [NumWays-1:0] corr_valid;
  lgs_exact_entry_t [NumWays-1:0] corr_entry;

  lgs_exact_entry_t [StashEntries-1:0] stash;
  lgs_exact_err_t [NumWays-1:0] lkp_err;
  lgs_exact_err_t [NumWays-1:0] eng_err;

  // way rams
  for (genvar w = 0; w < NumWays; w++) begin : g_way
    lgs_ram_dp #(
        .WIDTH(EntryCodeW),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .a_re_i   (a_re),
        .a_addr_i (a_addr[w]),
        .a_rdata_o(a_rdata[w]),
        .b_req_i  (b_req[w]),
        .b_we_i   (b_we[w]),
        .b_addr_i (b_addr[w]),
        .b_wdata_i(b_wdata[w]),
        .b_rdata_o(b_rdata[w])
    );
  end

  // scrub steps read through port a, in the cycle a lookup would have used
  assign scrub_valid = scrub_valid_i && init_done_o;

  lgs_exact_lookup #(
      .DEPTH(DEPTH)
  ) u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lkp_valid_i  (lkp_valid_i),
      .lkp_key_i    (lkp_key_i),
      .lkp_crc_a_i  (lkp_crc_a_i),
      .lkp_crc_b_i  (lkp_crc_b_i),
      .scrub_valid_i(scrub_valid),
      .scrub_slot_i (scrub_index_i[IdxW-1:0]),
      .a_re_o       (a_re),
      .a_addr_o     (a_addr),
      .a_rdata_i    (a_rdata),
      .stash_i      (stash),
      .res_valid_o  (res_valid_o),
      .res_hit_o    (res_hit_o),
      .res_dbe_o    (res_dbe_o),
      .res_action_o (res_action_o),
      .res_data_o   (res_data_o),
      .err_o        (lkp_err),
      .corr_valid_o (corr_valid),
      .corr_entry_o (corr_entry)
  );

  lgs_exact_engine #(
      .DEPTH(DEPTH)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tbl_req_valid_i(tbl_req_valid_i),
      .tbl_req_i      (tbl_req_i),
      .tbl_req_ready_o(tbl_req_ready_o),
      .tbl_rsp_o      (tbl_rsp_o),
      .b_req_o        (eng_req),
      .b_we_o         (eng_we),
      .b_addr_o       (eng_addr),
      .b_entry_o      (eng_entry),
      .b_rdata_i      (b_rdata),
      .rep_read_i     (rep_read),
      .rep_entry_o    (rep_entry),
      .rep_sbe_o      (rep_sbe),
      .rep_dbe_o      (rep_dbe),
      .stash_o        (stash),
      .seed_a_o       (seed_a_o),
      .seed_b_o       (seed_b_o),
      .err_o          (eng_err),
      .init_done_o    (init_done_o)
  );

  // scrub corrections and engine accesses on port b
  lgs_exact_fix #(
      .DEPTH(DEPTH)
  ) u_fix (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_o),
      .scrub_valid_i(scrub_valid),
      .scrub_slot_i (scrub_index_i[IdxW-1:0]),
      .corr_valid_i (corr_valid),
      .corr_entry_i (corr_entry),
      .eng_req_i    (eng_req),
      .eng_we_i     (eng_we),
      .eng_addr_i   (eng_addr),
      .eng_entry_i  (eng_entry),
      .rep_read_o   (rep_read),
      .rep_entry_i  (rep_entry),
      .rep_sbe_i    (rep_sbe),
      .rep_dbe_i    (rep_dbe),
      .rep_err_o    (rep_err),
      .quiet_o      (scrub_quiet),
      .b_req_o      (b_req),
      .b_we_o       (b_we),
      .b_addr_o     (b_addr),
      .b_wdata_o    (b_wdata)
  );

  // ecc events, port a reads by way, then port b reads by way. a scrub
  // correction that a repair makes is reported by the repair write instead,
  // and a repair write takes port b in a cycle without an engine read.
  logic [EccExactPorts-1:0] evt_valid;
  logic [NumWays-1:0] eng_err_valid;
  logic [NumWays-1:0] rep_err_valid;

  for (genvar w = 0; w < NumWays; w++) begin : g_evt
    always_comb begin
      scrub_err[w] = lkp_err[w];
      scrub_err[w].valid = lkp_err[w].valid && !scrub_quiet[w];
    end

    assign ecc_evt_o[w]         = lgs_exact_evt(scrub_err[w]);
    assign ecc_evt_o[NumWays+w] = lgs_exact_evt(eng_err[w].valid ? eng_err[w] : rep_err[w]);
    assign evt_valid[w]         = ecc_evt_o[w].valid;
    assign evt_valid[NumWays+w] = ecc_evt_o[NumWays+w].valid;
    assign eng_err_valid[w]     = eng_err[w].valid;
    assign rep_err_valid[w]     = rep_err[w].valid;
  end

`ifndef SYNTHESIS
  logic waiting_q;
  logic [WaitW-1:0] wait_q;

  // cycles from the first cycle a request is presented to its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      wait_q    <= '0;
    end else if (tbl_rsp_o.valid) begin
      waiting_q <= tbl_req_valid_i;
      wait_q    <= WaitW'(tbl_req_valid_i);
    end else if (waiting_q || tbl_req_valid_i) begin
      waiting_q <= 1'b1;
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end
  end
`endif

  `LGS_ASSERT_INIT(ExactDepth_A, DEPTH >= 256 && DEPTH <= 4096 && (DEPTH & (DEPTH - 1)) == 0)
  `LGS_ASSERT(InsertBound_A, waiting_q |-> wait_q <= WaitW'(InsertBound), clk_i, !rst_ni)
  `LGS_ASSERT(ReqHeld_A, tbl_req_valid_i && !tbl_req_ready_o |=> tbl_req_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(ReqStable_A, tbl_req_valid_i && !tbl_req_ready_o |=> $stable(tbl_req_i), clk_i,
              !rst_ni)
  `LGS_ASSERT(ExactStage_A, stage_i < StageW'(MaxStages), clk_i, !rst_ni)
  `LGS_ASSERT_INIT(ExactEccPorts_A, EccExactPorts == 2 * NumWays)
  `LGS_ASSERT_KNOWN(EccKnown_A, evt_valid, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(EccPortB_A, |(eng_err_valid & rep_err_valid), clk_i, !rst_ni)

endmodule
