module lgs_ctrl_cmd_sva
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           cmd_pop_i,
    input lgs_desc_t      cmd_desc_i,
    input logic           rsp_full_i,
    input logic           rsp_push_i,
    input lgs_rsp_entry_t rsp_entry_i
);

  logic       pending_q;
  logic [7:0] tag_q;
  logic [7:0] opcode_q;

  // the descriptor taken and not yet answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      tag_q     <= '0;
      opcode_q  <= '0;
    end else if (cmd_pop_i) begin
      pending_q <= 1'b1;
      tag_q     <= cmd_desc_i.tag;
      opcode_q  <= cmd_desc_i.opcode;
    end else if (rsp_push_i) begin
      pending_q <= 1'b0;
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  CmdOnePending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !(cmd_pop_i && pending_q))
  else $error("%m: CmdOnePending_A");

  CmdRspOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !rsp_push_i || pending_q)
  else $error("%m: CmdRspOnce_A");

  CmdRspMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !rsp_push_i || rsp_entry_i.tag == tag_q && rsp_entry_i.opcode == opcode_q)
  else $error("%m: CmdRspMatch_A");

  CmdRspRoom_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !(rsp_push_i && rsp_full_i))
  else $error("%m: CmdRspRoom_A");

endmodule
