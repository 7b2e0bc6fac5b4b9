`include "lgs_assert.svh"

module lgs_exact_write
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        sweep_i,
    input  logic             [     IdxW-1:0]            sweep_slot_i,
    input  logic                                        read_i,
    input  logic             [  NumWays-1:0][ IdxW-1:0] cand_slot_i,
    input  logic                                        walk_i,
    input  logic             [  NumWays-1:0]            walk_re_i,
    input  logic             [  NumWays-1:0][ IdxW-1:0] walk_slot_i,
    input  logic             [  NumWays-1:0][ IdxW-1:0] read_slot_i,
    input  logic                                        write_i,
    input  logic                                        insert_i,
    input  logic             [PathSlots-1:0][ WayW-1:0] path_way_i,
    input  logic             [PathSlots-1:0][ IdxW-1:0] path_slot_i,
    input  lgs_exact_entry_t [ MaxMoves-1:0]            path_entry_i,
    input  logic             [   MovesW-1:0]            step_i,
    input  lgs_exact_entry_t                            new_entry_i,
    output logic             [  NumWays-1:0]            b_req_o,
    output logic             [  NumWays-1:0]            b_we_o,
    output logic             [  NumWays-1:0][ IdxW-1:0] b_addr_o,
    output lgs_exact_entry_t [  NumWays-1:0]            b_entry_o,
    output logic             [  NumWays-1:0][DEPTH-1:0] mirror_o
);

  logic [WayW-1:0] way;

  assign way = path_way_i[step_i];

  // port b
  always_comb begin
    b_req_o   = '0;
    b_we_o    = '0;
    b_addr_o  = read_slot_i;
    b_entry_o = '0;

    if (sweep_i) begin
      b_req_o  = '1;
      b_we_o   = '1;
      b_addr_o = {NumWays{sweep_slot_i}};
    end else if (read_i) begin
      b_req_o  = '1;
      b_addr_o = cand_slot_i;
    end else if (walk_i) begin
      b_req_o  = walk_re_i;
      b_addr_o = walk_slot_i;
    end else if (write_i) begin
      // the path is written from its empty end, so a moved key is in its new
      // slot before the next write reuses its old one
      b_req_o[way]  = 1'b1;
      b_we_o[way]   = 1'b1;
      b_addr_o[way] = path_slot_i[step_i];
      if (step_i != '0) begin
        b_entry_o[way] = path_entry_i[step_i-1];
      end else if (insert_i) begin
        b_entry_o[way] = new_entry_i;
      end
    end
  end

  // valid mirror
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < NumWays; w++) begin
        mirror_o[w] <= '0;
      end
    end else if (write_i) begin
      mirror_o[way][path_slot_i[step_i]] <= insert_i;
    end
  end

  `LGS_ASSERT_NEVER(OneStep_A, $countones({sweep_i, read_i, walk_i, write_i}) > 1, clk_i, !rst_ni)

endmodule
