module lgs_ctrl_cmd_miter
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter int unsigned NUM_STAGES   = 1,
    parameter int unsigned TCAM_ENTRIES = 128,
    parameter int unsigned SALU_DEPTH   = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             cmd_valid_i,
    input logic [DescW-1:0] cmd_desc_i,
    input logic             rsp_full_i,

    input logic              commit_done_i,
    input logic              commit_active_i,
    input logic [EpochW-1:0] epoch_i,

    input logic          slot_ready_i,
    input lgs_ctrl_rsp_t ctrl_rsp_i,

    input logic         [NUM_STAGES-1:0] tbl_req_ready_i,
    input lgs_tbl_rsp_t [NUM_STAGES-1:0] tbl_rsp_i
);

  typedef struct packed {
    logic                  cmd_pop;
    logic                  rsp_push;
    lgs_rsp_entry_t        rsp_entry;
    logic                  busy;
    lgs_cfg_wr_t           cfg;
    logic                  commit_start;
    logic                  slot_valid;
    lgs_ctrl_req_t         slot_req;
    logic [NUM_STAGES-1:0] tbl_req_valid;
    lgs_tbl_req_t          tbl_req;
  } ports_t;

  ports_t orig;
  ports_t mutant;

  lgs_ctrl_cmd #(
      .NUM_STAGES  (NUM_STAGES),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_orig (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_desc_i     (cmd_desc_i),
      .cmd_pop_o      (orig.cmd_pop),
      .rsp_full_i     (rsp_full_i),
      .rsp_push_o     (orig.rsp_push),
      .rsp_entry_o    (orig.rsp_entry),
      .busy_o         (orig.busy),
      .cfg_o          (orig.cfg),
      .commit_start_o (orig.commit_start),
      .commit_done_i  (commit_done_i),
      .commit_active_i(commit_active_i),
      .epoch_i        (epoch_i),
      .slot_valid_o   (orig.slot_valid),
      .slot_req_o     (orig.slot_req),
      .slot_ready_i   (slot_ready_i),
      .ctrl_rsp_i     (ctrl_rsp_i),
      .tbl_req_valid_o(orig.tbl_req_valid),
      .tbl_req_o      (orig.tbl_req),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  lgs_ctrl_cmd_mutant #(
      .NUM_STAGES  (NUM_STAGES),
      .TCAM_ENTRIES(TCAM_ENTRIES),
      .SALU_DEPTH  (SALU_DEPTH)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_desc_i     (cmd_desc_i),
      .cmd_pop_o      (mutant.cmd_pop),
      .rsp_full_i     (rsp_full_i),
      .rsp_push_o     (mutant.rsp_push),
      .rsp_entry_o    (mutant.rsp_entry),
      .busy_o         (mutant.busy),
      .cfg_o          (mutant.cfg),
      .commit_start_o (mutant.commit_start),
      .commit_done_i  (commit_done_i),
      .commit_active_i(commit_active_i),
      .epoch_i        (epoch_i),
      .slot_valid_o   (mutant.slot_valid),
      .slot_req_o     (mutant.slot_req),
      .slot_ready_i   (slot_ready_i),
      .ctrl_rsp_i     (ctrl_rsp_i),
      .tbl_req_valid_o(mutant.tbl_req_valid),
      .tbl_req_o      (mutant.tbl_req),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The argument buffer is not reset, so both copies start from the same
  // contents. The mutant changes only its write condition.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (u_orig.arg_q == u_mutant.arg_q);
    end
  end

  // every output, at every cycle
  always_comb begin
    assert (orig == mutant);
  end

  // engine states in the order of their declaration
  localparam logic [3:0] EngIdle = 4'd0;
  localparam logic [3:0] EngCheck = 4'd1;
  localparam logic [3:0] EngCfg = 4'd2;
  localparam logic [3:0] EngTblReq = 4'd4;
  localparam logic [3:0] EngTblWait = 4'd5;
  localparam logic [3:0] EngRespond = 4'd8;

  // inductive strengthening
  logic [ArgW-1:0] arg_word;
  logic            arg_pending;
  logic            arg_idle;

  assign arg_word = {
    u_orig.desc_q.imm_hi, u_orig.desc_q.imm_lo, u_orig.desc_q[DescHdrW+:AxilDataW]
  };
  assign arg_pending = u_orig.state_q inside {EngRespond, EngIdle} && u_orig.opcode == OpArg;
  assign arg_idle = u_orig.state_q == EngIdle && u_orig.opcode == OpArg &&
                    u_orig.status_q == StOk && !u_orig.arg_poison_q;

  always_comb begin
    // the reset registers are equal
    assert (u_orig.state_q == u_mutant.state_q);
    assert (u_orig.desc_q == u_mutant.desc_q);
    assert (u_orig.status_q == u_mutant.status_q);
    assert (u_orig.moves_q == u_mutant.moves_q);
    assert (u_orig.data_q == u_mutant.data_q);
    assert (u_orig.beat_q == u_mutant.beat_q);
    assert (u_orig.commit_start_q == u_mutant.commit_start_q);
    assert (u_orig.cfg_q == u_mutant.cfg_q);
    assert (u_orig.slot_valid_q == u_mutant.slot_valid_q);
    assert (u_orig.slot_req_q == u_mutant.slot_req_q);
    assert (u_orig.tbl_valid_q == u_mutant.tbl_valid_q);
    assert (u_orig.tbl_req_q == u_mutant.tbl_req_q);
    assert (u_orig.arg_valid_q == u_mutant.arg_valid_q);
    assert (u_orig.arg_poison_q == u_mutant.arg_poison_q);

    // an argument descriptor goes from the check straight to its response
    if (!(u_orig.state_q inside {EngIdle, EngCheck, EngRespond})) begin
      assert (u_orig.opcode != OpArg);
    end

    // a refused argument has poisoned the buffer
    if (u_orig.state_q == EngIdle && u_orig.opcode == OpArg && u_orig.status_q != StOk) begin
      assert (u_orig.arg_poison_q);
    end

    // a table request was checked for its stage
    if (u_orig.state_q inside {EngTblReq, EngTblWait}) begin
      assert (u_orig.opcode inside {OpExactInsert, OpExactDelete, OpExactSeed});
      assert (u_orig.desc_q.stage < NUM_STAGES);
    end

    // a configuration write reads only slots it has checked
    if (u_orig.state_q == EngCfg) begin
      assert (u_orig.opcode == OpCfgWrite);
      assert (u_orig.desc_q.count == u_orig.args_needed);
      assert (!u_orig.arg_poison_q);
      assert (u_orig.arg_valid_q == u_orig.args_expected);
      assert (u_orig.beat_q < u_orig.desc_q.count);
    end

    // A valid slot of an unpoisoned buffer is equal, except the one of an
    // argument descriptor that is being answered or was just answered. The
    // mutant writes that slot from the idle cycle after the response.
    for (int unsigned s = 0; s < ArgSlots; s++) begin
      if (u_orig.arg_valid_q[s] && !u_orig.arg_poison_q &&
          !(arg_pending && u_orig.arg_slot == s)) begin
        assert (u_orig.arg_q[s] == u_mutant.arg_q[s]);
      end
      if (arg_idle && u_orig.arg_slot == s && u_orig.arg_valid_q[s]) begin
        assert (u_orig.arg_q[s] == arg_word);
      end
    end
  end

endmodule
