`include "lgs_assert.svh"

module lgs_ctrl_engine
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = NumStagesDefault,
    parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
    parameter int unsigned SALU_DEPTH   = SaluDepthDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      cmd_push_i,
    input  logic [         DescW-1:0] cmd_desc_i,
    output logic                      cmd_full_o,
    output logic [$clog2(CmdDepth):0] cmd_count_o,

    input  logic           rsp_full_i,
    output logic           rsp_push_o,
    output lgs_rsp_entry_t rsp_entry_o,

    output logic                             busy_o,
    output logic [EpochW-1:0]                epoch_o,
    output logic                             commit_active_o,
    output logic [       1:0][InflightW-1:0] inflight_o,

    input  logic [ScrubIntervalW-1:0] scrub_interval_i,
    input  logic                      scrub_restart_i,
    output logic [   ScrubIndexW-1:0] scrub_index_o,

    output lgs_cfg_wr_t cfg_o,
    output lgs_commit_t commit_o,
    input  logic        commit_busy_i,
    output logic        epoch_bank_o,
    input  logic        admit_valid_i,
    input  logic        admit_bank_i,
    input  logic        retire_valid_i,
    input  logic        retire_bank_i,

    output logic          ctrl_req_valid_o,
    output lgs_ctrl_req_t ctrl_req_o,
    input  logic          ctrl_req_ready_i,
    input  lgs_ctrl_rsp_t ctrl_rsp_i,

    output logic         [NUM_STAGES-1:0] tbl_req_valid_o,
    output lgs_tbl_req_t                  tbl_req_o,
    input  logic         [NUM_STAGES-1:0] tbl_req_ready_i,
    input  lgs_tbl_rsp_t [NUM_STAGES-1:0] tbl_rsp_i
);

  logic                      cmd_empty;
  logic                      cmd_pop;
  logic          [DescW-1:0] cmd_rdata;

  logic                      commit_start;
  logic                      commit_done;

  logic                      slot_valid;
  lgs_ctrl_req_t             slot_req;
  logic                      slot_ready;

  // command fifo, which takes a descriptor only when it has room so that the
  // register block needs no path from the fill level to the push
  lgs_fifo #(
      .WIDTH(DescW),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cmd_push_i && !cmd_full_o),
      .wdata_i(cmd_desc_i),
      .full_o (cmd_full_o),
      .pop_i  (cmd_pop),
      .rdata_o(cmd_rdata),
      .empty_o(cmd_empty),
      .count_o(cmd_count_o)
  );

  // command engine
  lgs_ctrl_cmd #(
      .NUM_STAGES  (NUM_STAGES),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (!cmd_empty),
      .cmd_desc_i     (cmd_rdata),
      .cmd_pop_o      (cmd_pop),
      .rsp_full_i     (rsp_full_i),
      .rsp_push_o     (rsp_push_o),
      .rsp_entry_o    (rsp_entry_o),
      .busy_o         (busy_o),
      .cfg_o          (cfg_o),
      .commit_start_o (commit_start),
      .commit_done_i  (commit_done),
      .commit_active_i(commit_active_o),
      .epoch_i        (epoch_o),
      .slot_valid_o   (slot_valid),
      .slot_req_o     (slot_req),
      .slot_ready_i   (slot_ready),
      .ctrl_rsp_i     (ctrl_rsp_i),
      .tbl_req_valid_o(tbl_req_valid_o),
      .tbl_req_o      (tbl_req_o),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  lgs_ctrl_commit u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (commit_start),
      .done_o        (commit_done),
      .epoch_o       (epoch_o),
      .active_o      (commit_active_o),
      .commit_o      (commit_o),
      .commit_busy_i (commit_busy_i),
      .epoch_bank_o  (epoch_bank_o),
      .admit_valid_i (admit_valid_i),
      .admit_bank_i  (admit_bank_i),
      .retire_valid_i(retire_valid_i),
      .retire_bank_i (retire_bank_i),
      .inflight_o    (inflight_o)
  );

  // control and scrub slots
  lgs_ctrl_scrub u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_i      (scrub_interval_i),
      .restart_i       (scrub_restart_i),
      .index_o         (scrub_index_o),
      .cmd_valid_i     (slot_valid),
      .cmd_req_i       (slot_req),
      .cmd_ready_o     (slot_ready),
      .ctrl_req_valid_o(ctrl_req_valid_o),
      .ctrl_req_o      (ctrl_req_o),
      .ctrl_req_ready_i(ctrl_req_ready_i)
  );

  `LGS_ASSERT_KNOWN(CmdPushKnown_A, cmd_push_i, clk_i, !rst_ni)

endmodule
