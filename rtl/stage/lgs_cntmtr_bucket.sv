`include "lgs_assert.svh"

module lgs_cntmtr_bucket
  import lgs_pkg::*;
  import lgs_cntmtr_pkg::*;
(
    input  logic [MtrBucketW-1:0] level_i,
    input  logic [  MtrBucketW:0] product_i,
    input  logic [MtrBucketW-1:0] cap_i,
    input  logic [MtrBucketW-1:0] cost_i,
    input  logic [MtrBucketW-1:0] cap_less_cost_i,
    input  logic                  cap_covers_cost_i,
    output logic [MtrBucketW-1:0] refilled_o,
    output logic [MtrBucketW-1:0] after_o,
    output logic                  enough_o
);

  localparam int unsigned SumW = MtrBucketW + 3;

  logic [MtrBucketW-1:0] sum;
  logic [      SumW-1:0] sum_less_cost;
  logic [      SumW-1:0] sum_less_cap;
  logic                  full;

  // three-operand sums share one carry-save stage ahead of the carry chain
  assign sum           = level_i + product_i[MtrBucketW-1:0];
  assign sum_less_cost = SumW'(level_i) + SumW'(product_i) - SumW'(cost_i);
  assign sum_less_cap  = SumW'(level_i) + SumW'(product_i) - SumW'(cap_i);
  assign full          = !sum_less_cap[SumW-1];

  // cap-based results were formed a cycle earlier, outside the loop
  assign refilled_o    = full ? cap_i : sum;
  assign after_o       = full ? cap_less_cost_i : sum_less_cost[MtrBucketW-1:0];
  assign enough_o      = full ? cap_covers_cost_i : !sum_less_cost[SumW-1];

endmodule
