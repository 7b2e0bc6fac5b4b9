`include "lgs_assert.svh"

module lgs_ctrl_regs
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = NumStagesDefault,
    parameter int unsigned EXACT_DEPTH  = ExactDepthDefault,
    parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
    parameter int unsigned SALU_DEPTH   = SaluDepthDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input  logic                          wr_valid_i,
    input  logic          [AxilAddrW-1:0] wr_addr_i,
    input  logic          [AxilDataW-1:0] wr_data_i,
    output lgs_axi_resp_e                 wr_resp_o,

    input  logic                          rd_valid_i,
    input  logic          [AxilAddrW-1:0] rd_addr_i,
    output logic                          rd_valid_o,
    output logic          [AxilDataW-1:0] rd_data_o,
    output lgs_axi_resp_e                 rd_resp_o,

    output logic                      cmd_push_o,
    output logic [         DescW-1:0] cmd_desc_o,
    input  logic                      cmd_full_i,
    input  logic [$clog2(CmdDepth):0] cmd_count_i,

    output logic                                rsp_pop_o,
    input  lgs_rsp_entry_t                      rsp_head_i,
    input  logic                                rsp_empty_i,
    input  logic           [$clog2(RspDepth):0] rsp_count_i,

    input logic [EpochW-1:0]                epoch_i,
    input logic                             commit_active_i,
    input logic                             engine_busy_i,
    input logic [       1:0][InflightW-1:0] inflight_i,

    output logic [ScrubIntervalW-1:0] scrub_interval_o,
    output logic                      scrub_restart_o,
    input  logic [   ScrubIndexW-1:0] scrub_index_i,

    input  logic                 stats_wr_hit_i,
    output logic                 stats_clear_o,
    input  logic                 stats_rd_hit_i,
    input  logic [AxilDataW-1:0] stats_rd_data_i,

    input  logic dbe_evt_i,
    output logic irq_o
);

  localparam int unsigned WordCntW = $clog2(DescWords);

  localparam logic [AxilDataW-1:0] BuildValue = {
    4'd0,
    4'($clog2(SALU_DEPTH)),
    4'd0,
    4'($clog2(TCAM_ENTRIES)),
    4'd0,
    4'($clog2(EXACT_DEPTH)),
    4'd0,
    4'(NUM_STAGES)
  };

  logic [AxilAddrW-1:0] wr_addr;
  logic [AxilAddrW-1:0] rd_addr;

  logic [WordCntW-1:0] word_cnt_q;
  logic [DescWords-2:0][AxilDataW-1:0] words_q;
  logic cmd_ovf_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic irq_q;
  logic [ScrubIntervalW-1:0] scrub_interval_q;
  logic scrub_restart_q;

  logic wr_cmd_data;
  logic wr_last_word;
  logic ovf_evt;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic wr_own_hit;

  logic own_rd_hit;
  logic [AxilDataW-1:0] own_rd_data;
  logic rd_pending_q;
  logic own_rd_hit_q;
  logic [AxilDataW-1:0] own_rd_data_q;

  logic unused_addr;
  assign unused_addr = ^{wr_addr_i[1:0], rd_addr_i[1:0]};

  assign wr_addr = {wr_addr_i[AxilAddrW-1:2], 2'b00};
  assign rd_addr = {rd_addr_i[AxilAddrW-1:2], 2'b00};

  // write decode, writes to read-only registers are ignored
  always_comb begin
    unique case (wr_addr)
      RegCmdData, RegCmdCtrl, RegRspPop, RegStatus, RegIrqStatus, RegIrqEnable, RegScrubInterval,
      RegId, RegBuild, RegEpoch, RegCmdLevel, RegRspStatus, RegRspData0, RegRspData1, RegRspData2,
      RegRspData3, RegScrubIndex, RegInflight:
      wr_own_hit = 1'b1;
      default: wr_own_hit = 1'b0;
    endcase
  end

  assign wr_cmd_data = wr_valid_i && wr_addr == RegCmdData;
  assign wr_last_word = wr_cmd_data && word_cnt_q == WordCntW'(DescWords - 1);
  assign ovf_evt = wr_last_word && cmd_full_i;

  // the command fifo refuses a descriptor by itself when it is full
  assign cmd_push_o = wr_last_word;
  assign cmd_desc_o = {wr_data_i, words_q};
  assign rsp_pop_o = wr_valid_i && wr_addr == RegRspPop && !rsp_empty_i;
  assign stats_clear_o = wr_valid_i && stats_wr_hit_i;
  assign scrub_interval_o = scrub_interval_q;

  always_comb begin
    if (ovf_evt) begin
      wr_resp_o = RespSlvErr;
    end else if (wr_own_hit || stats_wr_hit_i) begin
      wr_resp_o = RespOkay;
    end else begin
      wr_resp_o = RespDecErr;
    end
  end

  // descriptor assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_cnt_q <= '0;
      words_q <= '0;
    end else if (wr_valid_i && wr_addr == RegCmdCtrl && wr_data_i[0]) begin
      word_cnt_q <= '0;
    end else if (wr_cmd_data) begin
      if (!wr_last_word) begin
        words_q[word_cnt_q] <= wr_data_i;
      end
      word_cnt_q <= word_cnt_q + 1'b1;
    end
  end

  // status, interrupt and scrub registers
  always_comb begin
    irq_set = '0;
    irq_set[IrqEccDbe] = dbe_evt_i;
    irq_set[IrqCmdOvf] = ovf_evt;
  end
  assign irq_clear = (wr_valid_i && wr_addr == RegIrqStatus) ? wr_data_i[IrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ovf_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      scrub_interval_q <= '0;
      scrub_restart_q <= 1'b0;
    end else begin
      if (ovf_evt) begin
        cmd_ovf_q <= 1'b1;
      end else if (wr_valid_i && wr_addr == RegStatus && wr_data_i[StatusCmdOvf]) begin
        cmd_ovf_q <= 1'b0;
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (wr_valid_i && wr_addr == RegIrqEnable) begin
        irq_enable_q <= wr_data_i[IrqW-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
      scrub_restart_q <= wr_valid_i && wr_addr == RegScrubInterval;
      if (wr_valid_i && wr_addr == RegScrubInterval) begin
        scrub_interval_q <= wr_data_i;
      end
    end
  end

  assign irq_o = irq_q;

  // the restart follows the write by one cycle so that the timer loads the new interval
  assign scrub_restart_o = scrub_restart_q;

  // read decode
  always_comb begin
    own_rd_hit  = 1'b1;
    own_rd_data = '0;
    unique case (rd_addr)
      RegId: own_rd_data = LgsId;
      RegBuild: own_rd_data = BuildValue;
      RegStatus: begin
        own_rd_data[StatusReady] = ready_i;
        own_rd_data[StatusCmdOvf] = cmd_ovf_q;
        own_rd_data[StatusCommitActive] = commit_active_i;
        own_rd_data[StatusEngineBusy] = engine_busy_i;
      end
      RegEpoch: own_rd_data[EpochW-1:0] = epoch_i;
      RegCmdLevel: begin
        own_rd_data[4:0]   = 5'(cmd_count_i);
        own_rd_data[9:8]   = 2'(word_cnt_q);
        own_rd_data[20:16] = 5'(rsp_count_i);
      end
      RegRspStatus: begin
        if (!rsp_empty_i) begin
          own_rd_data = {
            8'd0, rsp_head_i.tag, rsp_head_i.opcode, rsp_head_i.moves, rsp_head_i.status
          };
          own_rd_data[RspValidBit] = 1'b1;
        end
      end
      RegRspData0: own_rd_data = rsp_empty_i ? '0 : rsp_head_i.data[0*AxilDataW+:AxilDataW];
      RegRspData1: own_rd_data = rsp_empty_i ? '0 : rsp_head_i.data[1*AxilDataW+:AxilDataW];
      RegRspData2: own_rd_data = rsp_empty_i ? '0 : rsp_head_i.data[2*AxilDataW+:AxilDataW];
      RegRspData3: own_rd_data = rsp_empty_i ? '0 : rsp_head_i.data[3*AxilDataW+:AxilDataW];
      RegIrqStatus: own_rd_data[IrqW-1:0] = irq_status_q;
      RegIrqEnable: own_rd_data[IrqW-1:0] = irq_enable_q;
      RegScrubInterval: own_rd_data = scrub_interval_q;
      RegScrubIndex: own_rd_data[ScrubIndexW-1:0] = scrub_index_i;
      RegInflight: begin
        own_rd_data[InflightW-1:0] = inflight_i[0];
        own_rd_data[16+:InflightW] = inflight_i[1];
      end
      RegCmdData, RegCmdCtrl, RegRspPop: ;
      default: own_rd_hit = 1'b0;
    endcase
  end

  // read data one cycle after the request, when the counter read returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q  <= 1'b0;
      own_rd_hit_q  <= 1'b0;
      own_rd_data_q <= '0;
    end else begin
      rd_pending_q <= rd_valid_i;
      if (rd_valid_i) begin
        own_rd_hit_q  <= own_rd_hit;
        own_rd_data_q <= own_rd_data;
      end
    end
  end

  assign rd_valid_o = rd_pending_q;
  assign rd_data_o  = own_rd_hit_q ? own_rd_data_q : stats_rd_hit_i ? stats_rd_data_i : '0;
  assign rd_resp_o  = (own_rd_hit_q || stats_rd_hit_i) ? RespOkay : RespDecErr;

  `LGS_ASSERT_NEVER(OwnAndStatsHit_A, wr_valid_i && wr_own_hit && stats_wr_hit_i, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(AccessBeforeReady_A, (wr_valid_i || rd_valid_i) && !ready_i, clk_i, !rst_ni)

endmodule
