module lgs_stage_ecc_prop
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input lgs_ecc_evt_t [EccSources-1:0] evt_i
);

  lgs_ecc_sum_t sum;
  lgs_ecc_sum_t expect_d;
  lgs_ecc_sum_t expect_q;

  lgs_stage_ecc u_ecc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .evt_i (evt_i),
      .sum_o (sum)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // every event once, and the first double-bit error from the top
  always_comb begin
    expect_d = '0;
    for (int s = EccSources - 1; s >= 0; s--) begin
      if (evt_i[s].valid && evt_i[s].dbe) begin
        if (!expect_d.dbe_valid) begin
          expect_d.dbe_valid = 1'b1;
          expect_d.dbe_unit  = evt_i[s].unit;
          expect_d.dbe_index = evt_i[s].index;
        end
        expect_d.dbe = expect_d.dbe + 1'b1;
      end
      if (evt_i[s].valid && !evt_i[s].dbe) begin
        expect_d.sbe = expect_d.sbe + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= expect_d;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (sum.sbe == expect_q.sbe);
      assert (sum.dbe == expect_q.dbe);
      assert (sum.dbe_valid == expect_q.dbe_valid);
      assert (sum.dbe_valid == (sum.dbe != '0));
      if (sum.dbe_valid) begin
        assert (sum.dbe_unit == expect_q.dbe_unit);
        assert (sum.dbe_index == expect_q.dbe_index);
      end
    end
  end

endmodule
