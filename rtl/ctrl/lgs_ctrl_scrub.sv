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
  logic out_free;
  logic accept;
  logic chain_scrub;
  logic [GapW-1:0] gap_q;
  logic take_scrub;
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

  // Output slot register, command requests first. A scrub that is due when the scrub before
  // it is accepted follows in the next cycle, so an interval of 1 still scrubs in every cycle.
  // Every other request keeps SlotSpacing cycles from the one before.
  assign accept = out_valid_q && ctrl_req_ready_i;
  assign chain_scrub = accept && out_q.scrub && pending_q && !cmd_valid_i;
  assign out_free = !out_valid_q && gap_q == '0;
  assign cmd_ready_o = out_free;
  assign take_scrub = (out_free && !cmd_valid_i && pending_q) || chain_scrub;

  always_comb begin
    scrub_req = '0;
    scrub_req.scrub = 1'b1;
    scrub_req.op = CtrlScrub;
    scrub_req.index = 16'(index_q);
  end

  // The register stays empty in the accept cycle and the gap and loads in the last cycle of
  // the spacing, so a command that arrives during the gap still goes ahead of a waiting scrub.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (accept && !chain_scrub) begin
      gap_q <= GapW'(SlotSpacing - 2);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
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
    end else if (out_free) begin
      out_valid_q <= cmd_valid_i || pending_q;
      if (cmd_valid_i) begin
        out_q <= cmd_req_i;
      end else if (pending_q) begin
        out_q   <= scrub_req;
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign ctrl_req_valid_o = out_valid_q;
  assign ctrl_req_o = out_q;
  assign index_o = index_q;

  `LGS_ASSERT(ReqHeld_A, ctrl_req_valid_o && !ctrl_req_ready_i |=> ctrl_req_valid_o && $stable
                         (ctrl_req_o), clk_i, !rst_ni)
  `LGS_ASSERT(CmdHeld_A, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_req_i), clk_i,
              !rst_ni)
  `LGS_ASSERT(SlotSpacing_A, accept && !chain_scrub |=> !ctrl_req_valid_o [* SlotSpacing - 1],
              clk_i, !rst_ni)
  `LGS_ASSERT(CommandSpacing_A,
              accept |=> !(ctrl_req_valid_o && !ctrl_req_o.scrub) [* SlotSpacing - 1], clk_i,
              !rst_ni)
  `LGS_ASSERT_NEVER(CmdNotScrub_A, cmd_valid_i && cmd_req_i.scrub, clk_i, !rst_ni)

endmodule
