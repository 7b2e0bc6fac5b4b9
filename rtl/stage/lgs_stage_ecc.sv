`include "lgs_assert.svh"

module lgs_stage_ecc
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  lgs_ecc_evt_t [EccSources-1:0] evt_i,
    output lgs_ecc_sum_t                  sum_o
);

  logic         [EccSources-1:0] valid;
  logic         [EccSources-1:0] sbe;
  logic         [EccSources-1:0] dbe;
  lgs_ecc_sum_t                  sum_d;

  function automatic lgs_ecc_unit_e source_unit(int unsigned source);
    if (source < EccSrcAction) return EccExact;
    if (source < EccSrcSalu) return EccAction;
    if (source == EccSrcSalu) return EccSalu0;
    if (source < EccSrcCounter) return EccSalu1;
    if (source == EccSrcCounter) return EccCounter;
    return EccMeter;
  endfunction

  for (genvar s = 0; s < EccSources; s++) begin : g_source
    assign valid[s] = evt_i[s].valid;
    assign sbe[s]   = evt_i[s].valid && !evt_i[s].dbe;
    assign dbe[s]   = evt_i[s].valid && evt_i[s].dbe;

    `LGS_ASSERT(SourceUnit_A, evt_i[s].valid |-> evt_i[s].unit == source_unit(s), clk_i, !rst_ni)
    `LGS_ASSERT(DbeUnit_A, !$past(rst_ni && dbe[s] && dbe < 2 << s) || sum_o.dbe_unit == $past(
                evt_i[s].unit), clk_i, !rst_ni)
    `LGS_ASSERT(DbeIndex_A, !$past(rst_ni && dbe[s] && dbe < 2 << s) || sum_o.dbe_index == $past(
                evt_i[s].index), clk_i, !rst_ni)
  end

  // counts, and the location of the highest source with a double-bit error
  always_comb begin
    sum_d     = '0;
    sum_d.sbe = EccCountW'($countones(sbe));
    sum_d.dbe = EccCountW'($countones(dbe));
    for (int unsigned s = 0; s < EccSources; s++) begin
      if (dbe[s]) begin
        sum_d.dbe_valid = 1'b1;
        sum_d.dbe_unit  = evt_i[s].unit;
        sum_d.dbe_index = evt_i[s].index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_o <= '0;
    end else begin
      sum_o <= sum_d;
    end
  end

  `LGS_ASSERT_INIT(CountFits_A, EccSources < (1 << EccCountW))
  `LGS_ASSERT_KNOWN(ValidKnown_A, valid, clk_i, !rst_ni)
  `LGS_ASSERT(SbeCount_A, !$past(rst_ni) || sum_o.sbe == $past($countones(sbe)), clk_i, !rst_ni)
  `LGS_ASSERT(DbeCount_A, !$past(rst_ni) || sum_o.dbe == $past($countones(dbe)), clk_i, !rst_ni)
  `LGS_ASSERT(DbeValid_A, sum_o.dbe_valid == (sum_o.dbe != '0), clk_i, !rst_ni)
  `LGS_COVER(SeveralSources_C, $countones(valid) > 1, clk_i, !rst_ni)
  `LGS_COVER(SeveralDbe_C, $countones(dbe) > 1, clk_i, !rst_ni)

endmodule
