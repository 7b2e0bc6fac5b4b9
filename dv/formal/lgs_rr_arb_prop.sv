module lgs_rr_arb_prop #(
    parameter int unsigned N = 3,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;

  lgs_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  lgs_rr_arb_sva #(
      .N(N)
  ) u_sva (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_i    (gnt)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // one grant, to a requester, whenever there is one
  always_comb begin
    if (rst_ni) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert (req_i == '0 || gnt != '0);
      assert (gnt == '0 || gnt[gnt_idx]);
    end
  end

endmodule
