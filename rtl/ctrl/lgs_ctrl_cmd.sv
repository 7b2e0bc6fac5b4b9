`include "lgs_assert.svh"

module lgs_ctrl_cmd
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = NumStagesDefault,
    parameter int unsigned TCAM_ENTRIES = TcamEntriesDefault,
    parameter int unsigned SALU_DEPTH   = SaluDepthDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             cmd_valid_i,
    input  logic [DescW-1:0] cmd_desc_i,
    output logic             cmd_pop_o,

    input  logic           rsp_full_i,
    output logic           rsp_push_o,
    output lgs_rsp_entry_t rsp_entry_o,

    output logic busy_o,

    output lgs_cfg_wr_t cfg_o,

    output logic              commit_start_o,
    input  logic              commit_done_i,
    input  logic              commit_active_i,
    input  logic [EpochW-1:0] epoch_i,

    output logic          slot_valid_o,
    output lgs_ctrl_req_t slot_req_o,
    input  logic          slot_ready_i,
    input  lgs_ctrl_rsp_t ctrl_rsp_i,

    output logic         [NUM_STAGES-1:0] tbl_req_valid_o,
    output lgs_tbl_req_t                  tbl_req_o,
    input  logic         [NUM_STAGES-1:0] tbl_req_ready_i,
    input  lgs_tbl_rsp_t [NUM_STAGES-1:0] tbl_rsp_i
);

  typedef enum logic [3:0] {
    EngIdle,
    EngCheck,
    EngCfg,
    EngCommit,
    EngTblReq,
    EngTblWait,
    EngSlotReq,
    EngSlotWait,
    EngRespond
  } eng_state_e;

  eng_state_e state_q;
  lgs_desc_t desc_q;
  lgs_status_e status_q;
  logic [MovesW-1:0] moves_q;
  logic [CtrlResultW-1:0] data_q;
  logic [ArgCountW-1:0] beat_q;
  logic commit_start_q;
  lgs_cfg_wr_t cfg_q;
  logic slot_valid_q;
  lgs_ctrl_req_t slot_req_q;
  logic [NUM_STAGES-1:0] tbl_valid_q;
  lgs_tbl_req_t tbl_req_q;

  // argument buffer
  logic [ArgSlots-1:0][ArgW-1:0] arg_q;
  logic [ArgSlots-1:0] arg_valid_q;
  logic arg_poison_q;

  // decode of the held descriptor
  lgs_opcode_e opcode;
  logic known;
  logic staged;
  logic reserved_set;
  logic stage_bad;
  logic array_bad;
  logic index_bad;
  logic arg_bad;
  logic busy_bad;
  lgs_status_e check_status;
  logic [ArgCountW-1:0] args_needed;
  logic [ArgSlots-1:0] args_expected;
  logic [TcamOperandW-1:0] arg_pair;
  logic [ArgCountW-1:0] arg_slot;
  logic last_beat;

  assign opcode = lgs_opcode_e'(desc_q.opcode);
  assign known = opcode_known(desc_q.opcode);
  assign arg_slot = desc_q.count;
  assign arg_pair = TcamOperandW'({arg_q[1], arg_q[0]});

  always_comb begin
    staged = 1'b1;
    args_needed = '0;
    index_bad = 1'b0;
    array_bad = 1'b0;
    unique case (opcode)
      OpArg: begin
        staged = 1'b0;
        index_bad = int'(desc_q.count) >= ArgSlots;
      end
      OpCommit: staged = 1'b0;
      OpCfgWrite: begin
        staged = cfg_target_staged(desc_q.target);
        array_bad = int'(desc_q.target) >= NumCfgTargets;
        args_needed = ArgCountW'(cfg_target_chunks(desc_q.target));
        index_bad = int'(desc_q.index) >= cfg_target_entries(desc_q.target);
      end
      OpExactInsert, OpExactDelete: args_needed = ArgCountW'(2);
      OpTcamWrite: begin
        args_needed = ArgCountW'(2);
        index_bad   = int'(desc_q.index) >= TCAM_ENTRIES;
      end
      OpRegRead, OpRegWrite: begin
        array_bad = int'(desc_q.array) >= NumArrays;
        index_bad = int'(desc_q.index) >= SALU_DEPTH;
      end
      OpCounterRead: index_bad = int'(desc_q.index) >= NumCounters;
      OpMeterCfg: begin
        args_needed = ArgCountW'(2);
        index_bad   = int'(desc_q.index) >= NumMeters;
      end
      OpMeterRead: index_bad = int'(desc_q.index) >= NumMeters;
      default: ;
    endcase
  end

  always_comb begin
    args_expected = '0;
    for (int i = 0; i < ArgSlots; i++) begin
      args_expected[i] = i < int'(desc_q.count);
    end
  end

  assign reserved_set = |(desc_q & ~desc_used_mask(desc_q.opcode, desc_q.target));
  assign stage_bad = staged && int'(desc_q.stage) >= NUM_STAGES;
  assign arg_bad = opcode != OpArg &&
      (arg_poison_q || desc_q.count != args_needed || arg_valid_q != args_expected);
  assign busy_bad = opcode == OpCommit && commit_active_i;

  always_comb begin
    if (!known) begin
      check_status = StBadOpcode;
    end else if (reserved_set) begin
      check_status = StReserved;
    end else if (stage_bad) begin
      check_status = StBadStage;
    end else if (array_bad) begin
      check_status = StBadArray;
    end else if (index_bad) begin
      check_status = StBadIndex;
    end else if (arg_bad) begin
      check_status = StArgError;
    end else if (busy_bad) begin
      check_status = StBusy;
    end else begin
      check_status = StOk;
    end
  end

  assign last_beat = beat_q == desc_q.count - 1'b1;

  // engine
  assign cmd_pop_o = state_q == EngIdle && cmd_valid_i && !rsp_full_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EngIdle;
      desc_q <= '0;
      status_q <= StOk;
      moves_q <= '0;
      data_q <= '0;
      beat_q <= '0;
      commit_start_q <= 1'b0;
      cfg_q <= '0;
      slot_valid_q <= 1'b0;
      slot_req_q <= '0;
      tbl_valid_q <= '0;
      tbl_req_q <= '0;
    end else begin
      commit_start_q <= 1'b0;
      cfg_q.valid <= 1'b0;
      unique case (state_q)
        EngIdle: begin
          if (cmd_pop_o) begin
            desc_q  <= lgs_desc_t'(cmd_desc_i);
            state_q <= EngCheck;
          end
        end

        EngCheck: begin
          status_q <= check_status;
          moves_q  <= '0;
          data_q   <= '0;
          beat_q   <= '0;
          if (check_status != StOk) begin
            state_q <= EngRespond;
          end else begin
            unique case (opcode)
              OpCfgWrite: state_q <= EngCfg;
              OpCommit: begin
                commit_start_q <= 1'b1;
                state_q <= EngCommit;
              end
              OpExactInsert, OpExactDelete, OpExactSeed: begin
                tbl_valid_q <= NUM_STAGES'(1) << desc_q.stage;
                tbl_req_q   <= '0;
                if (opcode == OpExactSeed) begin
                  tbl_req_q.op  <= TblSeed;
                  tbl_req_q.key <= ExactKeyW'({desc_q.imm_hi, desc_q.imm_lo});
                end else begin
                  tbl_req_q.op  <= opcode == OpExactInsert ? TblInsert : TblDelete;
                  tbl_req_q.key <= {arg_q[1][KeyHiW-1:0], arg_q[0]};
                end
                if (opcode == OpExactInsert) begin
                  tbl_req_q.action <= desc_q.imm_lo[ActionIdxW-1:0];
                  tbl_req_q.data   <= desc_q.imm_hi;
                end
                state_q <= EngTblReq;
              end
              OpTcamWrite, OpRegRead, OpRegWrite, OpCounterRead, OpMeterCfg, OpMeterRead: begin
                slot_valid_q <= 1'b1;
                slot_req_q <= '0;
                slot_req_q.stage <= desc_q.stage;
                slot_req_q.array <= desc_q.array[0];
                slot_req_q.clear <= desc_q.clear;
                slot_req_q.index <= desc_q.index;
                unique case (opcode)
                  OpTcamWrite: begin
                    slot_req_q.op <= CtrlTcamWrite;
                    slot_req_q.operand <= CtrlOperandW'(arg_pair[TcamOperandW-1:0]);
                  end
                  OpRegRead: slot_req_q.op <= CtrlRegRead;
                  OpRegWrite: begin
                    slot_req_q.op <= CtrlRegWrite;
                    slot_req_q.operand <= CtrlOperandW'({desc_q.imm_hi, desc_q.imm_lo});
                  end
                  OpCounterRead: slot_req_q.op <= CtrlCntRead;
                  OpMeterCfg: begin
                    slot_req_q.op <= CtrlMeterCfg;
                    slot_req_q.operand <= CtrlOperandW'(arg_pair[MeterOperandW-1:0]);
                  end
                  default: slot_req_q.op <= CtrlMeterRead;
                endcase
                state_q <= EngSlotReq;
              end
              default: state_q <= EngRespond;
            endcase
          end
        end

        EngCfg: begin
          cfg_q.valid <= 1'b1;
          cfg_q.stage <= staged ? desc_q.stage : '0;
          cfg_q.target <= lgs_cfg_target_e'(desc_q.target);
          cfg_q.index <= desc_q.index;
          cfg_q.chunk <= CfgChunkW'(beat_q);
          cfg_q.last <= last_beat;
          cfg_q.data <= arg_q[beat_q];
          beat_q <= beat_q + 1'b1;
          if (last_beat) begin
            state_q <= EngRespond;
          end
        end

        EngCommit: begin
          if (commit_done_i) begin
            data_q  <= CtrlResultW'(epoch_i);
            state_q <= EngRespond;
          end
        end

        EngTblReq: begin
          if (|(tbl_valid_q & tbl_req_ready_i)) begin
            tbl_valid_q <= '0;
            state_q <= EngTblWait;
          end
        end

        EngTblWait: begin
          if (tbl_rsp_i[desc_q.stage].valid) begin
            status_q <= tbl_rsp_i[desc_q.stage].status;
            moves_q  <= opcode == OpExactInsert ? tbl_rsp_i[desc_q.stage].moves : '0;
            state_q  <= EngRespond;
          end
        end

        EngSlotReq: begin
          if (slot_ready_i) begin
            slot_valid_q <= 1'b0;
            state_q <= EngSlotWait;
          end
        end

        EngSlotWait: begin
          if (ctrl_rsp_i.valid) begin
            status_q <= ctrl_rsp_i.status;
            data_q   <= ctrl_rsp_i.status == StOk ? ctrl_rsp_i.data : '0;
            state_q  <= EngRespond;
          end
        end

        EngRespond: state_q <= EngIdle;

        default: state_q <= EngIdle;
      endcase
    end
  end

  // argument slots are updated when the descriptor is answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arg_valid_q  <= '0;
      arg_poison_q <= 1'b0;
    end else if (state_q == EngRespond) begin
      if (opcode != OpArg) begin
        arg_valid_q  <= '0;
        arg_poison_q <= 1'b0;
      end else if (status_q == StOk) begin
        arg_valid_q[arg_slot] <= 1'b1;
      end else begin
        arg_poison_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == EngRespond && opcode == OpArg && status_q == StOk) begin
      arg_q[arg_slot] <= {desc_q.imm_hi, desc_q.imm_lo, desc_q[DescHdrW+:AxilDataW]};
    end
  end

  assign rsp_push_o = state_q == EngRespond;
  assign rsp_entry_o = '{
          data: data_q,
          tag: desc_q.tag,
          opcode: desc_q.opcode,
          moves: moves_q,
          status: status_q
      };

  assign busy_o = state_q != EngIdle;
  assign cfg_o = cfg_q;
  assign commit_start_o = commit_start_q;
  assign slot_valid_o = slot_valid_q;
  assign slot_req_o = slot_req_q;
  assign tbl_req_valid_o = tbl_valid_q;
  assign tbl_req_o = tbl_req_q;

  `LGS_ASSERT_NEVER(RspPushFull_A, rsp_push_o && rsp_full_i, clk_i, !rst_ni)
  `LGS_ASSERT(TblHeld_A, |tbl_req_valid_o && !(|(tbl_req_valid_o & tbl_req_ready_i)) |=> $stable
                         (tbl_req_valid_o) && $stable(tbl_req_o), clk_i, !rst_ni)
  `LGS_ASSERT(TblOneHot_A, $onehot0(tbl_req_valid_o), clk_i, !rst_ni)
  `LGS_ASSERT(SlotHeld_A, slot_valid_o && !slot_ready_i |=> slot_valid_o && $stable(slot_req_o),
              clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(StrayCtrlRsp_A, ctrl_rsp_i.valid && state_q != EngSlotWait, clk_i, !rst_ni)
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_tbl_chk
    `LGS_ASSERT_NEVER(StrayTblRsp_A,
                      tbl_rsp_i[s].valid && !(state_q == EngTblWait && int'(desc_q.stage) == s),
                      clk_i, !rst_ni)
  end
  `LGS_ASSERT_NEVER(CfgWithoutArgs_A, cfg_o.valid && !arg_valid_q[cfg_o.chunk], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CommitNotDone_A, commit_done_i && state_q != EngCommit, clk_i, !rst_ni)

endmodule
