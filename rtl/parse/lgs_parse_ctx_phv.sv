`include "lgs_assert.svh"

module lgs_parse_ctx_phv
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             clear_i,
    input  logic                             write_i,
    input  logic [CtxPhvSliceBytes-1:0]      en_i,
    input  logic [CtxPhvSliceBytes-1:0][7:0] data_i,
    output logic [CtxPhvSliceBytes-1:0][7:0] phv_o
);

  logic [CtxPhvSliceBytes-1:0][7:0] phv_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      phv_q <= '0;
    end else if (write_i) begin
      for (int k = 0; k < CtxPhvSliceBytes; k++) begin
        if (en_i[k]) phv_q[k] <= data_i[k];
      end
    end
  end

  assign phv_o = phv_q;

  `LGS_ASSERT_INIT(SlicesTilePhv_A, CtxPhvBytes % CtxPhvSliceBytes == 0)

endmodule
