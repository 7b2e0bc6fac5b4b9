module lgs_secded_prop
  import lgs_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CodeW  = DATA_W + lgs_secded_check_bits(DATA_W)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [DATA_W-1:0] data_i,
    input logic [ CodeW-1:0] flip_i
);

  logic [ CodeW-1:0] code;
  logic [DATA_W-1:0] corrected;
  logic              sbe;
  logic              dbe;

  lgs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  lgs_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i(code ^ flip_i),
      .data_o(corrected),
      .sbe_o (sbe),
      .dbe_o (dbe)
  );

  lgs_secded_sva #(
      .DATA_W(DATA_W)
  ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .data_i     (data_i),
      .flip_i     (flip_i),
      .corrected_i(corrected),
      .sbe_i      (sbe),
      .dbe_i      (dbe)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
