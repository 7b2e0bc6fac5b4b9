module lgs_secded_sva
  import lgs_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CodeW  = DATA_W + lgs_secded_check_bits(DATA_W)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [DATA_W-1:0] data_i,
    input logic [ CodeW-1:0] flip_i,
    input logic [DATA_W-1:0] corrected_i,
    input logic              sbe_i,
    input logic              dbe_i
);

  logic [CodeW-1:0] rest;
  logic             single;
  logic             double;

  // one flipped bit, or two
  assign rest   = flip_i & (flip_i - 1'b1);
  assign single = flip_i != '0 && rest == '0;
  assign double = rest != '0 && (rest & (rest - 1'b1)) == '0;

  // the assertions are written out rather than with the assertion macros,
  // which the proof front end compiles out.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end

  SecdedClean_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      flip_i != '0 || (corrected_i == data_i && !sbe_i && !dbe_i))
  else $error("%m: SecdedClean_A");

  SecdedSingle_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      !single || (corrected_i == data_i && sbe_i && !dbe_i))
  else $error("%m: SecdedSingle_A");

  SecdedDouble_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) !double || (!sbe_i && dbe_i))
  else $error("%m: SecdedDouble_A");

endmodule
