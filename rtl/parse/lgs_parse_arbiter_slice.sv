`include "lgs_assert.svh"

module lgs_parse_arbiter_slice
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        out_valid_i,
    input  logic [        PortW-1:0]                    out_port_i,
    input  logic                                        ctrl_valid_i,
    input  logic [     NumPorts-1:0][ArbiterSliceW-1:0] rdata_i,
    input  logic [ArbiterSliceW-1:0]                    ctrl_i,
    output logic [ArbiterSliceW-1:0]                    phv_o
);

  logic [     NumPorts-1:0] source;
  logic [ArbiterSliceW-1:0] phv_d;
  logic [ArbiterSliceW-1:0] phv_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign source[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
  end

  // the control slot is a fifth source beside the four stores, zero outside its operand words
  always_comb begin
    phv_d = ctrl_i & {ArbiterSliceW{ctrl_valid_i}};
    for (int p = 0; p < NumPorts; p++) begin
      phv_d |= rdata_i[p] & {ArbiterSliceW{source[p]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phv_q <= '0;
    end else begin
      phv_q <= phv_d;
    end
  end

  assign phv_o = phv_q;

  `LGS_ASSERT_NEVER(TwoSources_A, out_valid_i && ctrl_valid_i, clk_i, !rst_ni)

endmodule
