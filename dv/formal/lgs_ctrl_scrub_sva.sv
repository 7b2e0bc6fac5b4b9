module lgs_ctrl_scrub_sva
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
#(
    parameter  int unsigned COUNT_W      = ScrubIntervalW,
    parameter  bit          CHECK_INPUTS = 1'b1,
    localparam int unsigned SlotSpacing  = NumPorts + 1,
    localparam int unsigned CmdWaitBound = 2 * SlotSpacing,
    localparam int unsigned SpaceW       = $clog2(SlotSpacing + 1),
    localparam int unsigned WaitW        = $clog2(CmdWaitBound + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic          [ScrubIntervalW-1:0] interval_i,
    input logic                               restart_i,
    input logic          [   ScrubIndexW-1:0] index_i,
    input logic                               cmd_valid_i,
    input lgs_ctrl_req_t                      cmd_req_i,
    input logic                               cmd_ready_i,
    input logic                               ctrl_req_valid_i,
    input lgs_ctrl_req_t                      ctrl_req_i,
    input logic                               ctrl_req_ready_i
);

  localparam logic [COUNT_W-1:0] CountMax = '1;

  logic accept;
  logic scrub_accept;
  logic cmd_accept;
  logic cmd_taken;

  assign accept       = ctrl_req_valid_i && ctrl_req_ready_i;
  assign scrub_accept = accept && ctrl_req_i.scrub;
  assign cmd_accept   = accept && !ctrl_req_i.scrub;
  assign cmd_taken    = cmd_valid_i && cmd_ready_i;

  // spacing from the last accepted request
  logic [SpaceW-1:0] space_q;
  logic              last_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q    <= SpaceW'(SlotSpacing);
      last_cmd_q <= 1'b0;
    end else if (accept) begin
      space_q    <= SpaceW'(1);
      last_cmd_q <= !ctrl_req_i.scrub;
    end else if (space_q < SpaceW'(SlotSpacing)) begin
      space_q <= space_q + 1'b1;
    end
  end

  // a request held from the cycle before is not a new one
  logic          out_held_q;
  lgs_ctrl_req_t out_req_q;
  logic          scrub_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_held_q <= 1'b0;
      out_req_q  <= '0;
    end else begin
      out_held_q <= ctrl_req_valid_i && !ctrl_req_ready_i;
      out_req_q  <= ctrl_req_i;
    end
  end

  assign scrub_issue = ctrl_req_valid_i && ctrl_req_i.scrub && !out_held_q;

  // ages of the last two scrub slots issued, forgotten at a restart
  logic [COUNT_W-1:0] issue_age_q;
  logic [COUNT_W-1:0] prior_age_q;
  logic               issue_known_q;
  logic               prior_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_age_q   <= CountMax;
      prior_age_q   <= CountMax;
      issue_known_q <= 1'b0;
      prior_known_q <= 1'b0;
    end else begin
      if (scrub_issue) begin
        issue_age_q <= COUNT_W'(1);
        prior_age_q <= issue_age_q == CountMax ? CountMax : issue_age_q + 1'b1;
      end else begin
        if (issue_age_q != CountMax) issue_age_q <= issue_age_q + 1'b1;
        if (prior_age_q != CountMax) prior_age_q <= prior_age_q + 1'b1;
      end
      if (restart_i) begin
        issue_known_q <= 1'b0;
        prior_known_q <= 1'b0;
      end else if (scrub_issue) begin
        issue_known_q <= 1'b1;
        prior_known_q <= issue_known_q;
      end
    end
  end

  // steady run: since the last restart or reset no command has been offered
  // and ready has stayed high. a restart cycle belongs to no run, because it
  // already shows the new interval. the scrub slot that waited at the restart
  // may come first, so the spacing is checked from the second scrub slot on
  logic               steady_q;
  logic [        1:0] run_scrubs_q;
  logic [COUNT_W-1:0] since_q;
  logic [COUNT_W-1:0] scrub_age_q;
  logic               steady;

  assign steady = steady_q && !restart_i && !cmd_valid_i && ctrl_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q     <= 1'b1;
      run_scrubs_q <= '0;
      since_q      <= COUNT_W'(1);
      scrub_age_q  <= CountMax;
    end else begin
      if (restart_i) begin
        steady_q     <= 1'b1;
        run_scrubs_q <= '0;
        since_q      <= COUNT_W'(1);
      end else begin
        steady_q <= steady;
        if (scrub_accept && run_scrubs_q != 2'd2) run_scrubs_q <= run_scrubs_q + 1'b1;
        if (since_q != CountMax) since_q <= since_q + 1'b1;
      end
      if (scrub_accept) begin
        scrub_age_q <= COUNT_W'(1);
      end else if (scrub_age_q != CountMax) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
    end
  end

  // the first two scrub slots of a run come within the interval and twice the
  // interval of the restart, plus the spacing of a command accepted before it
  logic [ScrubIntervalW+1:0] run_bound;

  assign run_bound = (ScrubIntervalW + 2)'(interval_i) * (run_scrubs_q == '0 ? 1 : 2) +
                     (ScrubIntervalW + 2)'(SlotSpacing);

  // commands accepted at the input and not yet sent, and the wait of the oldest
  logic [      1:0] owed_q;
  logic [WaitW-1:0] wait_q;
  logic             cmd_waiting;

  assign cmd_waiting = cmd_valid_i || owed_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      wait_q <= '0;
    end else begin
      if (cmd_taken && !cmd_accept && owed_q != '1) begin
        owed_q <= owed_q + 1'b1;
      end else if (!cmd_taken && cmd_accept && owed_q != '0) begin
        owed_q <= owed_q - 1'b1;
      end
      if (!cmd_waiting || !ctrl_req_ready_i || cmd_accept) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // scrub slots accepted since reset
  logic [ScrubIndexW-1:0] scrub_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_count_q <= '0;
    end else if (scrub_accept) begin
      scrub_count_q <= scrub_count_q + 1'b1;
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  ScrubCmdSpacing_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(cmd_accept && space_q < SpaceW'(SlotSpacing)))
  else $error("%m: ScrubCmdSpacing_A");

  ScrubAfterCmd_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(accept && last_cmd_q && space_q < SpaceW'(SlotSpacing)))
  else $error("%m: ScrubAfterCmd_A");

  ScrubInterval_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(steady && run_scrubs_q == 2'd2 &&
        scrub_accept != (ScrubIntervalW'(scrub_age_q) == interval_i)))
  else $error("%m: ScrubInterval_A");

  ScrubFirst_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(steady && run_scrubs_q != 2'd2 && interval_i != '0 && !scrub_accept &&
        (ScrubIntervalW + 2)'(since_q) >= run_bound))
  else $error("%m: ScrubFirst_A");

  // a scrub slot that falls due while another one waits is not issued, so of
  // three slots issued in a row the third falls due at least one interval
  // after the first was issued
  ScrubOneWaiting_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(scrub_issue && !restart_i && prior_known_q && ScrubIntervalW'(prior_age_q) < interval_i))
  else $error("%m: ScrubOneWaiting_A");

  ScrubReqHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !out_held_q || ctrl_req_valid_i && ctrl_req_i == out_req_q)
  else $error("%m: ScrubReqHeld_A");

  // the index may count a presented scrub slot before it is accepted
  ScrubIndexNext_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      index_i == scrub_count_q ||
      ctrl_req_valid_i && ctrl_req_i.scrub && index_i == scrub_count_q + 1'b1)
  else $error("%m: ScrubIndexNext_A");

  ScrubIndexSlot_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(scrub_accept && ctrl_req_i.index != 16'(scrub_count_q)))
  else $error("%m: ScrubIndexSlot_A");

  ScrubCmdOwed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(cmd_accept && owed_q == '0 && !cmd_taken))
  else $error("%m: ScrubCmdOwed_A");

  ScrubCmdWait_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !(cmd_waiting && ctrl_req_ready_i && !cmd_accept && wait_q >= WaitW'(CmdWaitBound - 1)))
  else $error("%m: ScrubCmdWait_A");

  // the interval changes only with a restart, a command is held until it is
  // taken, and commands never carry the scrub flag
  if (CHECK_INPUTS) begin : g_inputs
    logic                               cmd_held_q;
    lgs_ctrl_req_t                      cmd_req_q;
    logic          [ScrubIntervalW-1:0] interval_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_held_q <= 1'b0;
        cmd_req_q  <= '0;
        interval_q <= '0;
      end else begin
        cmd_held_q <= cmd_valid_i && !cmd_ready_i;
        cmd_req_q  <= cmd_req_i;
        interval_q <= interval_i;
      end
    end

    ScrubIntervalHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        restart_i || interval_i == interval_q)
    else $error("%m: ScrubIntervalHeld_A");

    ScrubCmdHeld_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        !cmd_held_q || cmd_valid_i && cmd_req_i == cmd_req_q)
    else $error("%m: ScrubCmdHeld_A");

    ScrubCmdFlag_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
        !(cmd_valid_i && cmd_req_i.scrub))
    else $error("%m: ScrubCmdFlag_A");
  end

endmodule
