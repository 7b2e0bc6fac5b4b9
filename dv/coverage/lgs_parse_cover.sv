`include "lgs_assert.svh"

module lgs_parse_cover
  import lgs_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input lgs_perr_evt_t perr_evt_i
);

  function automatic logic seen(lgs_perr_evt_t evt, lgs_perr_e perr, lgs_policy_e policy);
    return evt.valid && evt.perr == perr && evt.policy == policy;
  endfunction

  // error code under each policy
  `LGS_COVER(TruncDrop_C, seen(perr_evt_i, PerrTrunc, PolicyDrop), clk_i, !rst_ni)
  `LGS_COVER(TruncContinue_C, seen(perr_evt_i, PerrTrunc, PolicyContinue), clk_i, !rst_ni)
  `LGS_COVER(TruncCpu_C, seen(perr_evt_i, PerrTrunc, PolicyCpu), clk_i, !rst_ni)
  `LGS_COVER(LenMinDrop_C, seen(perr_evt_i, PerrLenMin, PolicyDrop), clk_i, !rst_ni)
  `LGS_COVER(LenMinContinue_C, seen(perr_evt_i, PerrLenMin, PolicyContinue), clk_i, !rst_ni)
  `LGS_COVER(LenMinCpu_C, seen(perr_evt_i, PerrLenMin, PolicyCpu), clk_i, !rst_ni)
  `LGS_COVER(LenMatchDrop_C, seen(perr_evt_i, PerrLenMatch, PolicyDrop), clk_i, !rst_ni)
  `LGS_COVER(LenMatchContinue_C, seen(perr_evt_i, PerrLenMatch, PolicyContinue), clk_i, !rst_ni)
  `LGS_COVER(LenMatchCpu_C, seen(perr_evt_i, PerrLenMatch, PolicyCpu), clk_i, !rst_ni)
  `LGS_COVER(StackDrop_C, seen(perr_evt_i, PerrStack, PolicyDrop), clk_i, !rst_ni)
  `LGS_COVER(StackContinue_C, seen(perr_evt_i, PerrStack, PolicyContinue), clk_i, !rst_ni)
  `LGS_COVER(StackCpu_C, seen(perr_evt_i, PerrStack, PolicyCpu), clk_i, !rst_ni)
  `LGS_COVER(BudgetDrop_C, seen(perr_evt_i, PerrBudget, PolicyDrop), clk_i, !rst_ni)
  `LGS_COVER(BudgetContinue_C, seen(perr_evt_i, PerrBudget, PolicyContinue), clk_i, !rst_ni)
  `LGS_COVER(BudgetCpu_C, seen(perr_evt_i, PerrBudget, PolicyCpu), clk_i, !rst_ni)
  `LGS_COVER(MissDrop_C, seen(perr_evt_i, PerrMiss, PolicyDrop), clk_i, !rst_ni)
  `LGS_COVER(MissContinue_C, seen(perr_evt_i, PerrMiss, PolicyContinue), clk_i, !rst_ni)
  `LGS_COVER(MissCpu_C, seen(perr_evt_i, PerrMiss, PolicyCpu), clk_i, !rst_ni)

endmodule

bind lgs_parse lgs_parse_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .perr_evt_i(perr_evt_o)
);
