// the first cycle of every proof is in reset
module lgs_formal_start (
    input logic clk_i,
    input logic rst_ni
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

endmodule
