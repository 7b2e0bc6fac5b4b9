`include "lgs_assert.svh"

module lgs_parse_step_cover
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             step_i,
    input logic             accept_i,
    input logic [StepW-1:0] steps_i
);

  // the last step of the budget, accepted or out of budget
  `LGS_COVER(AcceptLastStep_C, step_i && accept_i && steps_i == StepW'(ParseBudget - 1), clk_i,
             !rst_ni)
  `LGS_COVER(BudgetLastStep_C, step_i && !accept_i && steps_i == StepW'(ParseBudget - 1), clk_i,
             !rst_ni)

endmodule

bind lgs_parse_step lgs_parse_step_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .step_i  (step_d.valid && read_i.hit),
    .accept_i(action.accept),
    .steps_i (cv.steps)
);
