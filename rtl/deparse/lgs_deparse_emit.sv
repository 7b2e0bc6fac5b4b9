`include "lgs_assert.svh"

module lgs_deparse_emit
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input lgs_slot_kind_e                                              kind_i,
    input logic                                                        epoch_i,
    input logic           [NumHeaders-1:0]                             hdr_valid_i,
    input logic           [  CfgBanks-1:0][ImageBytes-1:0][HdrIdW-1:0] hdr_id_i,

    output logic [ImageBytes-1:0] emit_o
);

  // image bytes whose header is valid, packets only
  logic [ImageBytes-1:0][HdrIdW-1:0] hdr_id;
  logic [ImageBytes-1:0]             emit;
  logic [ImageBytes-1:0]             emit_q;

  assign hdr_id = hdr_id_i[epoch_i];

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      emit[k] = (kind_i == SlotPkt) && hdr_valid_i[hdr_id[k]];
    end
  end

  always_ff @(posedge clk_i) begin
    emit_q <= emit;
  end

  assign emit_o = emit_q;

  `LGS_ASSERT_KNOWN(EpochKnown_A, epoch_i, clk_i, !rst_ni)

endmodule
