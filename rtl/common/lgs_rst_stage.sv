`include "lgs_assert.svh"

module lgs_rst_stage (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic release_ni,
  output logic rst_no
);

  logic stage_q;

  // The stage flops of several units share every input, so keep stops
  // synthesis from merging them into one flop for the whole block.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= release_ni;
    end
  end

  assign rst_no = stage_q;

  `LGS_ASSERT(ReleaseFollows_A, rst_no |-> $past(release_ni), clk_i, !rst_ni)

endmodule
