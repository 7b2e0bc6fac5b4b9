`include "lgs_assert.svh"

module lgs_ctrl_commit
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              start_i,
    output logic              done_o,
    output logic [EpochW-1:0] epoch_o,
    output logic              active_o,

    output lgs_commit_t commit_o,
    input  logic        commit_busy_i,
    output logic        epoch_bank_o,

    input logic admit_valid_i,
    input logic admit_bank_i,
    input logic retire_valid_i,
    input logic retire_bank_i,

    output logic [1:0][InflightW-1:0] inflight_o
);

  // admission goes on through a commit, and a frame decided before the switch reaches
  // admit_bank_i with the old bank up to the cycle after the switch pulse
  localparam int unsigned DrainGuard = 4;
  localparam int unsigned GuardW = $clog2(DrainGuard + 1);

  typedef enum logic [2:0] {
    CommitIdle,
    CommitLoad,
    CommitSettle,
    CommitCopy,
    CommitParse,
    CommitParseWait,
    CommitDrain
  } commit_state_e;

  commit_state_e state_q;
  commit_state_e state_d;
  lgs_commit_t commit_q;
  lgs_commit_t commit_d;
  logic [EpochW-1:0] epoch_q;
  logic [GuardW-1:0] guard_q;
  logic [1:0][InflightW-1:0] inflight_q;
  logic old_bank_empty;

  assign old_bank_empty = inflight_q[~epoch_q[0]] == '0;

  // the stages and the deparser copy into the idle bank first, then the parser copies into its
  // own idle bank, and the epoch switches. admission never stops, and the drain keeps the next
  // commit off the old bank until no frame of it is left
  always_comb begin
    state_d = state_q;
    commit_d = '0;
    commit_d.bank = commit_q.bank;
    unique case (state_q)
      CommitIdle: begin
        if (start_i) begin
          commit_d.load = 1'b1;
          commit_d.bank = ~epoch_q[0];
          state_d = CommitLoad;
        end
      end
      CommitLoad: state_d = CommitSettle;
      CommitSettle: state_d = CommitCopy;
      CommitCopy: begin
        if (!commit_busy_i) begin
          commit_d.parse_load = 1'b1;
          state_d = CommitParse;
        end
      end
      CommitParse: state_d = CommitParseWait;
      CommitParseWait: begin
        if (!commit_busy_i) begin
          commit_d.switch_epoch = 1'b1;
          state_d = CommitDrain;
        end
      end
      CommitDrain: begin
        if (guard_q == GuardW'(DrainGuard) && old_bank_empty) begin
          state_d = CommitIdle;
        end
      end
      default: state_d = CommitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CommitIdle;
      commit_q <= '0;
      epoch_q  <= '0;
      guard_q  <= '0;
    end else begin
      state_q  <= state_d;
      commit_q <= commit_d;
      if (commit_d.switch_epoch) begin
        epoch_q <= epoch_q + 1'b1;
      end
      if (state_q != CommitDrain) begin
        guard_q <= '0;
      end else if (guard_q != GuardW'(DrainGuard)) begin
        guard_q <= guard_q + 1'b1;
      end
    end
  end

  assign commit_o = commit_q;
  assign epoch_o = epoch_q;
  assign epoch_bank_o = epoch_q[0];
  assign active_o = state_q != CommitIdle;
  assign done_o = commit_q.switch_epoch;

  // frames in flight per bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic admit;
    logic retire;
    assign admit  = admit_valid_i && admit_bank_i == 1'(b);
    assign retire = retire_valid_i && retire_bank_i == 1'(b);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q[b] <= '0;
      end else if (admit && !retire) begin
        inflight_q[b] <= inflight_q[b] + 1'b1;
      end else if (retire && !admit) begin
        inflight_q[b] <= inflight_q[b] - 1'b1;
      end
    end
    `LGS_ASSERT_NEVER(InflightUnderflow_A, retire && !admit && inflight_q[b] == '0, clk_i, !rst_ni)
    `LGS_ASSERT_NEVER(InflightOverflow_A, admit && !retire && inflight_q[b] == '1, clk_i, !rst_ni)
  end

  assign inflight_o = inflight_q;

  `LGS_ASSERT_NEVER(StartWhileActive_A, start_i && state_q != CommitIdle, clk_i, !rst_ni)
  `LGS_ASSERT(OnePulse_A, $onehot0({commit_q.load, commit_q.parse_load, commit_q.switch_epoch}),
              clk_i, !rst_ni)
  `LGS_ASSERT(LoadTargetsIdleBank_A, commit_q.load |-> commit_q.bank != epoch_q[0], clk_i, !rst_ni)
  `LGS_ASSERT(LoadBankDrained_A,
              (commit_q.load || commit_q.parse_load) |-> inflight_q[commit_q.bank] == '0, clk_i,
              !rst_ni)

endmodule
