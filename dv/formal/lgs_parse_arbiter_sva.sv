module lgs_parse_arbiter_sva
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             out_valid_i,
    input logic              [   PortW-1:0] out_port_i,
    input logic                             ctrl_valid_i,
    input lgs_parse_result_t [NumPorts-1:0] rdata_i,
    input lgs_slot_t                        slot_i
);

  // the decision of the previous cycle, which the slot of this cycle carries
  logic                       out_valid_q;
  logic           [PortW-1:0] out_port_q;
  logic                       ctrl_valid_q;
  lgs_slot_kind_e             kind_q;
  logic                       one_slot;
  logic                       port_ok;
  logic                       slot_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_port_q   <= '0;
      ctrl_valid_q <= 1'b0;
      kind_q       <= SlotNone;
    end else begin
      out_valid_q  <= out_valid_i;
      out_port_q   <= out_port_i;
      ctrl_valid_q <= ctrl_valid_i;
      kind_q       <= rdata_i[out_port_i].kind;
    end
  end

  always_comb begin
    one_slot = !(out_valid_i && ctrl_valid_i);
    port_ok  = !(out_valid_i && out_valid_q && out_port_i == out_port_q);
    if (ctrl_valid_q) begin
      slot_ok = slot_i.meta.kind inside {SlotCtrl, SlotScrub};
    end else if (out_valid_q) begin
      slot_ok = slot_i.meta.kind == kind_q && slot_i.meta.port == out_port_q &&
          kind_q inside {SlotPkt, SlotDrop, SlotPunt};
    end else begin
      slot_ok = slot_i.meta.kind == SlotNone;
    end
  end

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  SlotOne_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) one_slot)
  else $error("%m: SlotOne_A");

  SlotPortTwice_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) port_ok)
  else $error("%m: SlotPortTwice_A");

  SlotSource_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) slot_ok)
  else $error("%m: SlotSource_A");

endmodule
