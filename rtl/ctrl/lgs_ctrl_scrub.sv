`include "lgs_assert.svh"

module lgs_ctrl_scrub
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [ScrubIntervalW-1:0] interval_i,
    input  logic                      restart_i,
    output logic [   ScrubIndexW-1:0] index_o,

    input  logic          cmd_valid_i,
    input  lgs_ctrl_req_t cmd_req_i,
    output logic          cmd_ready_o,

    output logic          ctrl_req_valid_o,
    output lgs_ctrl_req_t ctrl_req_o,
    input  logic          ctrl_req_ready_i
);

  // one command slot per turn of the four-port release round-robin
  localparam int unsigned SlotSpacing = NumPorts + 1;
  localparam int unsigned GapW = $clog2(SlotSpacing);

  logic [ScrubIntervalW-1:0] count_q;
  logic expire;
  logic pending_q;
  logic [ScrubIndexW-1:0] index_q;
  logic out_valid_q;
  lgs_ctrl_req_t out_q;
  logic accept;
  logic take_cmd;
  logic take_scrub;
  logic chain_scrub;
  logic [GapW-1:0] age_q;
  logic [GapW-1:0] wait_q;
  logic [GapW-1:0] scrub_wait;
  logic long_interval;
  lgs_ctrl_req_t scrub_req;

  // interval timer
  assign expire = interval_i != '0 && count_q <= ScrubIntervalW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      pending_q <= 1'b0;
    end else if (restart_i) begin
      count_q   <= interval_i;
      pending_q <= 1'b0;
    end else begin
      if (expire) begin
        count_q <= interval_i;
      end else if (interval_i != '0) begin
        count_q <= count_q - 1'b1;
      end
      if (expire) begin
        pending_q <= 1'b1;
      end else if (take_scrub) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Spacing from the last accepted slot. A command keeps SlotSpacing cycles from the slots
  // before and after it, and a scrub keeps the interval, at most SlotSpacing, from a scrub
  // before it. At an interval of 1 the next scrub is chained in the accept cycle.
  assign long_interval = interval_i >= ScrubIntervalW'(SlotSpacing);

  always_comb begin
    if (long_interval) begin
      scrub_wait = GapW'(SlotSpacing - 1);
    end else if (interval_i != '0) begin
      scrub_wait = GapW'(interval_i - 1'b1);
    end else begin
      scrub_wait = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q  <= GapW'(SlotSpacing - 1);
      wait_q <= '0;
    end else if (accept) begin
      age_q  <= GapW'(1);
      wait_q <= out_q.scrub ? scrub_wait : GapW'(SlotSpacing - 1);
    end else if (age_q != GapW'(SlotSpacing - 1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // The register loads only once the spacing has passed, not ahead of it, so a command that
  // arrives during the spacing still goes ahead of a waiting scrub.
  assign accept = out_valid_q && ctrl_req_ready_i;
  assign cmd_ready_o = !out_valid_q && age_q == GapW'(SlotSpacing - 1);
  assign take_cmd = cmd_valid_i && cmd_ready_o;
  assign chain_scrub = accept && out_q.scrub && pending_q && !cmd_valid_i && scrub_wait == '0;
  assign take_scrub = (!out_valid_q && !cmd_valid_i && pending_q && age_q >= wait_q) || chain_scrub;

  always_comb begin
    scrub_req = '0;
    scrub_req.scrub = 1'b1;
    scrub_req.op = CtrlScrub;
    scrub_req.index = 16'(index_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      index_q <= '0;
    end else if (chain_scrub) begin
      out_q   <= scrub_req;
      index_q <= index_q + 1'b1;
    end else if (accept) begin
      out_valid_q <= 1'b0;
    end else if (take_cmd) begin
      out_valid_q <= 1'b1;
      out_q <= cmd_req_i;
    end else if (take_scrub) begin
      out_valid_q <= 1'b1;
      out_q <= scrub_req;
      index_q <= index_q + 1'b1;
    end
  end

  assign ctrl_req_valid_o = out_valid_q;
  assign ctrl_req_o = out_q;
  assign index_o = index_q;

  `LGS_ASSERT(ReqHeld_A, ctrl_req_valid_o && !ctrl_req_ready_i |=> ctrl_req_valid_o && $stable
                         (ctrl_req_o), clk_i, !rst_ni)
  `LGS_ASSERT(CmdHeld_A, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_req_i), clk_i,
              !rst_ni)
  `LGS_ASSERT(SlotSpacing_A, accept && !out_q.scrub |=> !ctrl_req_valid_o [* SlotSpacing - 1],
              clk_i, !rst_ni)
  `LGS_ASSERT(CommandSpacing_A,
              accept |=> !(ctrl_req_valid_o && !ctrl_req_o.scrub) [* SlotSpacing - 1], clk_i,
              !rst_ni)
  for (genvar k = 2; k < SlotSpacing; k++) begin : g_scrub_spacing
    `LGS_ASSERT(
        ScrubSpacing_A,
        accept && out_q.scrub && interval_i == ScrubIntervalW'(k) |=> !ctrl_req_valid_o [* k - 1],
        clk_i, !rst_ni)
  end
  `LGS_ASSERT(ScrubSpacingMax_A,
              accept && out_q.scrub && long_interval |=> !ctrl_req_valid_o [* SlotSpacing - 1],
              clk_i, !rst_ni)
  `LGS_ASSERT(CmdWait_A, cmd_valid_i && !ctrl_req_valid_o |-> ##[0:SlotSpacing-2] cmd_ready_o,
              clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(CmdNotScrub_A, cmd_valid_i && cmd_req_i.scrub, clk_i, !rst_ni)

endmodule
