// decoder of the hitless proof. check bits of zero mark a clean word, all
// ones a double-bit error and any other value a corrected single-bit error,
// so the data bits are what the real decoder returns for up to one error.
module lgs_secded_dec
  import lgs_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CheckW = lgs_secded_check_bits(DATA_W),
    localparam int unsigned CodeW  = DATA_W + CheckW
) (
    input  logic [ CodeW-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              sbe_o,
    output logic              dbe_o
);

  logic [CheckW-1:0] check;

  assign check  = code_i[CodeW-1:DATA_W];
  assign data_o = code_i[DATA_W-1:0];
  assign dbe_o  = check == '1;
  assign sbe_o  = check != '0 && !dbe_o;

endmodule
