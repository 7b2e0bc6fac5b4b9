module lgs_ctrl_cmd_prop
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = 1,
    parameter int unsigned TCAM_ENTRIES = 16,
    parameter int unsigned SALU_DEPTH   = 256,
    parameter int unsigned RSP_DEPTH    = 2,
    localparam int unsigned RspCountW   = $clog2(RSP_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             cmd_valid_i,
    input logic [DescW-1:0] cmd_desc_i,
    input logic             rsp_pop_i,

    input logic              commit_done_i,
    input logic              commit_active_i,
    input logic [EpochW-1:0] epoch_i,

    input logic          slot_ready_i,
    input lgs_ctrl_rsp_t ctrl_rsp_i,

    input logic         [NUM_STAGES-1:0] tbl_req_ready_i,
    input lgs_tbl_rsp_t [NUM_STAGES-1:0] tbl_rsp_i
);

  logic                            cmd_pop;
  logic                            rsp_full;
  logic                            rsp_push;
  lgs_rsp_entry_t                  rsp_entry;
  logic                            rsp_empty;
  logic                            busy;
  lgs_cfg_wr_t                     cfg;
  logic                            commit_start;
  logic                            slot_valid;
  lgs_ctrl_req_t                   slot_req;
  logic           [NUM_STAGES-1:0] tbl_req_valid;
  lgs_tbl_req_t                    tbl_req;
  logic                            rsp_head;
  logic           [ RspCountW-1:0] rsp_count;

  lgs_ctrl_cmd #(
      .NUM_STAGES  (NUM_STAGES),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_desc_i     (cmd_desc_i),
      .cmd_pop_o      (cmd_pop),
      .rsp_full_i     (rsp_full),
      .rsp_push_o     (rsp_push),
      .rsp_entry_o    (rsp_entry),
      .busy_o         (busy),
      .cfg_o          (cfg),
      .commit_start_o (commit_start),
      .commit_done_i  (commit_done_i),
      .commit_active_i(commit_active_i),
      .epoch_i        (epoch_i),
      .slot_valid_o   (slot_valid),
      .slot_req_o     (slot_req),
      .slot_ready_i   (slot_ready_i),
      .ctrl_rsp_i     (ctrl_rsp_i),
      .tbl_req_valid_o(tbl_req_valid),
      .tbl_req_o      (tbl_req),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  // the response fifo, with the entry reduced to one bit
  lgs_fifo #(
      .WIDTH(1),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_push),
      .wdata_i(rsp_entry.tag[0]),
      .full_o (rsp_full),
      .pop_i  (rsp_pop_i),
      .rdata_o(rsp_head),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
  );

  lgs_ctrl_cmd_sva u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_pop_i  (cmd_pop),
      .cmd_desc_i (lgs_desc_t'(cmd_desc_i)),
      .rsp_full_i (rsp_full),
      .rsp_push_i (rsp_push),
      .rsp_entry_i(rsp_entry)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // firmware pops only a waiting response (PopEmpty_A of lgs_fifo)
  always_comb begin
    if (rst_ni) begin
      assume (!(rsp_pop_i && rsp_empty));
    end
  end

  // inductive strengthening
  always_comb begin
    if (rst_ni) begin
      assert (u_sva.pending_q == busy);
    end
  end

  logic unused;
  assign unused = ^{cfg, commit_start, slot_valid, slot_req, tbl_req_valid, tbl_req, rsp_head,
                    rsp_count};

endmodule
