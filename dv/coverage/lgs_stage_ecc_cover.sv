`include "lgs_assert.svh"

module lgs_stage_ecc_cover
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input lgs_ecc_evt_t [EccSources-1:0] evt_i
);

  function automatic logic seen(lgs_ecc_evt_t [EccSources-1:0] evt, lgs_ecc_unit_e unit, logic dbe);
    for (int s = 0; s < EccSources; s++) begin
      if (evt[s].valid && evt[s].unit == unit && evt[s].dbe == dbe) return 1'b1;
    end
    return 1'b0;
  endfunction

  // corrected and double-bit events of each table
  `LGS_COVER(SbeExact_C, seen(evt_i, EccExact, 1'b0), clk_i, !rst_ni)
  `LGS_COVER(DbeExact_C, seen(evt_i, EccExact, 1'b1), clk_i, !rst_ni)
  `LGS_COVER(SbeAction_C, seen(evt_i, EccAction, 1'b0), clk_i, !rst_ni)
  `LGS_COVER(DbeAction_C, seen(evt_i, EccAction, 1'b1), clk_i, !rst_ni)
  `LGS_COVER(SbeSalu0_C, seen(evt_i, EccSalu0, 1'b0), clk_i, !rst_ni)
  `LGS_COVER(DbeSalu0_C, seen(evt_i, EccSalu0, 1'b1), clk_i, !rst_ni)
  `LGS_COVER(SbeSalu1_C, seen(evt_i, EccSalu1, 1'b0), clk_i, !rst_ni)
  `LGS_COVER(DbeSalu1_C, seen(evt_i, EccSalu1, 1'b1), clk_i, !rst_ni)
  `LGS_COVER(SbeCounter_C, seen(evt_i, EccCounter, 1'b0), clk_i, !rst_ni)
  `LGS_COVER(DbeCounter_C, seen(evt_i, EccCounter, 1'b1), clk_i, !rst_ni)
  `LGS_COVER(SbeMeter_C, seen(evt_i, EccMeter, 1'b0), clk_i, !rst_ni)
  `LGS_COVER(DbeMeter_C, seen(evt_i, EccMeter, 1'b1), clk_i, !rst_ni)

endmodule

bind lgs_stage_ecc lgs_stage_ecc_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .evt_i (evt_i)
);
