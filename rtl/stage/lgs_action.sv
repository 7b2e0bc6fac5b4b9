`include "lgs_assert.svh"

module lgs_action
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
  import lgs_action_pkg::*;
#(
    parameter int unsigned SALU_DEPTH = SaluDepthDefault
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic               [      StageW-1:0] stage_i,
    input  lgs_cfg_wr_t                           cfg_i,
    input  lgs_commit_t                           commit_i,
    input  logic               [  ActionIdxW-1:0] error_index_i,
    output logic                                  commit_busy_o,
    input  logic                                  rd_valid_i,
    input  logic                                  rd_epoch_i,
    input  logic               [ ActionAddrW-1:0] rd_index_i,
    input  logic                                  scrub_valid_i,
    input  logic               [ ActionAddrW-1:0] scrub_index_i,
    input  lgs_phv_t                              phv_i,
    input  logic               [ ActionDataW-1:0] action_data_i,
    input  logic               [            31:0] hash0_i,
    input  logic               [            31:0] hash1_i,
    output lgs_salu_req_t      [     NumSalu-1:0] salu_req_o,
    output lgs_cntmtr_req_t                       cntmtr_req_o,
    output lgs_stateful_dest_t                    dest_o,
    output lgs_phv_t                              phv_o,
    output logic               [  NumHeaders-1:0] hdr_set_o,
    output logic               [  NumHeaders-1:0] hdr_clear_o,
    output lgs_ecc_evt_t       [ActionCopies-1:0] ecc_evt_o,
    output logic                                  init_done_o
);

  localparam int unsigned WordToMerge = MergeCycle - WordCycle;

  // the reserved bits of the word are stored with it but never read
  logic word_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  lgs_action_word_t word;
  /* verilator lint_on UNUSEDSIGNAL */

  lgs_action_mem u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (stage_i),
      .cfg_i        (cfg_i),
      .commit_i     (commit_i),
      .error_index_i(error_index_i),
      .busy_o       (commit_busy_o),
      .rd_valid_i   (rd_valid_i),
      .rd_epoch_i   (rd_epoch_i),
      .rd_index_i   (rd_index_i),
      .scrub_valid_i(scrub_valid_i),
      .scrub_index_i(scrub_index_i),
      .word_valid_o (word_valid),
      .word_o       (word),
      .ecc_evt_o    (ecc_evt_o),
      .init_done_o  (init_done_o)
  );


  lgs_action_alu u_alu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (word_valid),
      .ops_i        (word.ops),
      .phv_i        (phv_i),
      .action_data_i(action_data_i),
      .hash0_i      (hash0_i),
      .hash1_i      (hash1_i),
      .phv_o        (phv_o)
  );

  // stateful requests
  lgs_salu_req_t [NumSalu-1:0] salu_req_d;
  lgs_cntmtr_req_t cntmtr_req_d;
  lgs_stateful_dest_t dest_d;

  // container reads of the stateful controls
  localparam int unsigned ReadOpnd = 0;
  localparam int unsigned ReadIndex = ReadOpnd + 2 * NumSalu;
  localparam int unsigned ReadCnt = ReadIndex + NumSalu;
  localparam int unsigned ReadMtr = ReadCnt + 1;
  localparam int unsigned ReadColor = ReadMtr + 1;
  localparam int unsigned Reads = ReadColor + 1;

  lgs_cnt_id_t [Reads-1:0]       read_id;
  logic        [Reads-1:0][31:0] read_value;

  always_comb begin
    for (int unsigned a = 0; a < NumSalu; a++) begin
      read_id[ReadOpnd+2*a]   = word.salu[a].opnd0;
      read_id[ReadOpnd+2*a+1] = word.salu[a].opnd1;
      read_id[ReadIndex+a]    = word.salu[a].index.cnt;
    end
    read_id[ReadCnt]   = word.cntmtr.cnt_index.cnt;
    read_id[ReadMtr]   = word.cntmtr.mtr_index.cnt;
    read_id[ReadColor] = word.cntmtr.color_src;
  end

  for (genvar r = 0; r < Reads; r++) begin : g_read
    logic [ 7:0] b_value;
    logic [15:0] h_value;
    logic [31:0] w_value;

    lgs_action_pick u_pick (
        .phv_i(phv_i),
        .idx_i(read_id[r].idx),
        .b_o  (b_value),
        .h_o  (h_value),
        .w_o  (w_value)
    );

    assign read_value[r] = lgs_class_value(read_id[r].cls, b_value, h_value, w_value);
  end

  function automatic logic [31:0] operand(lgs_cnt_class_e cls, logic [31:0] value,
                                          logic [31:0] data);
    return (cls == lgs_cnt_class_e'(2'd3)) ? data : value;
  endfunction

  function automatic logic [31:0] index_value(
      lgs_index_kind_e kind, logic [4:0] shift, logic [31:0] value, logic [31:0] first_hash,
      logic [31:0] second_hash, logic [31:0] data, int unsigned depth);
    return lgs_index_source(kind, shift, first_hash, second_hash, value, data) & 32'(depth - 1);
  endfunction

  always_comb begin
    for (int unsigned a = 0; a < NumSalu; a++) begin
      salu_req_d[a].valid = word_valid && word.salu[a].enable;
      salu_req_d[a].prog = word.salu[a].prog;
      salu_req_d[a].index = 16'(index_value(
        word.salu[a].index.kind,
        word.salu[a].index.shift,
        read_value[ReadIndex+a],
        hash0_i,
        hash1_i,
        action_data_i,
        SALU_DEPTH
      ));
      salu_req_d[a].opnd[0] =
          operand(word.salu[a].opnd0.cls, read_value[ReadOpnd+2*a], action_data_i);
      salu_req_d[a].opnd[1] =
          operand(word.salu[a].opnd1.cls, read_value[ReadOpnd+2*a+1], action_data_i);
      dest_d.salu_en[a] = word_valid && word.salu[a].enable && word.salu[a].out_en;
      dest_d.salu_dst[a] = word.salu[a].out_dst;
    end
    cntmtr_req_d.valid = word_valid && (word.cntmtr.cnt_en || word.cntmtr.mtr_en);
    cntmtr_req_d.cnt_en = word_valid && word.cntmtr.cnt_en;
    cntmtr_req_d.cnt_index = CntIndexW'(index_value(
      word.cntmtr.cnt_index.kind,
      word.cntmtr.cnt_index.shift,
      read_value[ReadCnt],
      hash0_i,
      hash1_i,
      action_data_i,
      1 << CntIndexW
    ));
    cntmtr_req_d.mtr_en = word_valid && word.cntmtr.mtr_en;
    cntmtr_req_d.mtr_index = MtrIndexW'(index_value(
      word.cntmtr.mtr_index.kind,
      word.cntmtr.mtr_index.shift,
      read_value[ReadMtr],
      hash0_i,
      hash1_i,
      action_data_i,
      1 << MtrIndexW
    ));
    cntmtr_req_d.color_in = ColorW'(read_value[ReadColor]);
    dest_d.color_en = word_valid && word.cntmtr.mtr_en && word.cntmtr.color_en;
    dest_d.color_dst = word.cntmtr.color_dst;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      salu_req_o   <= '0;
      cntmtr_req_o <= '0;
    end else begin
      salu_req_o   <= salu_req_d;
      cntmtr_req_o <= cntmtr_req_d;
    end
  end

  // destinations and header masks wait for the stateful results
  lgs_stateful_dest_t [StatefulLatency:0] dest_q;
  logic [WordToMerge-1:0][NumHeaders-1:0] hdr_set_q;
  logic [WordToMerge-1:0][NumHeaders-1:0] hdr_clear_q;

  // the destinations are taken with the requests, one cycle before the units
  // see them, so the queue is one entry longer than the unit latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_q      <= '0;
      hdr_set_q   <= '0;
      hdr_clear_q <= '0;
    end else begin
      dest_q[0]      <= dest_d;
      hdr_set_q[0]   <= word_valid ? word.hdr_set : '0;
      hdr_clear_q[0] <= word_valid ? word.hdr_clear : '0;
      for (int unsigned d = 1; d <= StatefulLatency; d++) begin
        dest_q[d] <= dest_q[d-1];
      end
      for (int unsigned d = 1; d < WordToMerge; d++) begin
        hdr_set_q[d]   <= hdr_set_q[d-1];
        hdr_clear_q[d] <= hdr_clear_q[d-1];
      end
    end
  end

  assign dest_o      = dest_q[StatefulLatency];
  assign hdr_set_o   = hdr_set_q[WordToMerge-1];
  assign hdr_clear_o = hdr_clear_q[WordToMerge-1];

  `LGS_ASSERT_INIT(AluLatency_A, AluLatency == MergeCycle - WordCycle)
  `LGS_ASSERT_INIT(SaluDepthPow2_A, (SALU_DEPTH & (SALU_DEPTH - 1)) == 0)

endmodule
