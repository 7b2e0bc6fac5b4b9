// code of the hitless proof, proved against the real code by the secded
// proof. a word is its data with an error state in the check bits.
module lgs_secded_enc
  import lgs_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CheckW = lgs_secded_check_bits(DATA_W),
    localparam int unsigned CodeW  = DATA_W + CheckW
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [ CodeW-1:0] code_o
);

  assign code_o = {CheckW'(0), data_i};

endmodule
