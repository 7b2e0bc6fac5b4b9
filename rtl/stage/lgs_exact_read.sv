`include "lgs_assert.svh"

module lgs_exact_read
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic             [NumWays-1:0]                 issue_i,
    input  logic             [NumWays-1:0]                 rep_read_i,
    input  logic             [NumWays-1:0][EntryCodeW-1:0] rdata_i,
    input  logic             [NumWays-1:0][      IdxW-1:0] slot_i,
    input  logic                                           load_i,
    output lgs_exact_entry_t [NumWays-1:0]                 dec_entry_o,
    output logic             [NumWays-1:0]                 dec_sbe_o,
    output logic             [NumWays-1:0]                 dec_dbe_o,
    output lgs_exact_entry_t [NumWays-1:0]                 entry_o,
    output logic             [NumWays-1:0]                 dbe_o,
    output lgs_exact_err_t   [NumWays-1:0]                 err_o
);

  logic [NumWays-1:0][EntryCodeW-1:0] raw_q;
  logic [NumWays-1:0]                 issue_q;
  logic [NumWays-1:0]                 rep_read_q;
  logic [NumWays-1:0]                 decode_q;

  for (genvar w = 0; w < NumWays; w++) begin : g_dec
    lgs_secded_dec #(
        .DATA_W(EntryW)
    ) u_dec (
        .code_i(raw_q[w]),
        .data_o(dec_entry_o[w]),
        .sbe_o (dec_sbe_o[w]),
        .dbe_o (dec_dbe_o[w])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NumWays; w++) begin
      if (issue_q[w] || rep_read_q[w]) raw_q[w] <= rdata_i[w];
    end
    if (load_i) begin
      entry_o <= dec_entry_o;
      dbe_o   <= dec_dbe_o;
    end
  end

  // every engine read is checked and reported, also when a drain step is
  // abandoned before its decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q    <= '0;
      rep_read_q <= '0;
      decode_q   <= '0;
      err_o      <= '0;
    end else begin
      issue_q    <= issue_i;
      rep_read_q <= rep_read_i;
      decode_q   <= issue_q;
      for (int w = 0; w < NumWays; w++) begin
        err_o[w].valid <= decode_q[w] && (dec_sbe_o[w] || dec_dbe_o[w]);
        err_o[w].dbe   <= dec_dbe_o[w];
        err_o[w].way   <= WayW'(w);
        err_o[w].slot  <= MaxSlotW'(slot_i[w]);
      end
    end
  end

  `LGS_ASSERT_NEVER(RepairBesideEngine_A, (issue_i & rep_read_i) != '0, clk_i, !rst_ni)

endmodule
