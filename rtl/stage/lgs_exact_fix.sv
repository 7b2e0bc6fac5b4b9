`include "lgs_assert.svh"

module lgs_exact_fix
  import lgs_pkg::*;
  import lgs_exact_pkg::*;
#(
    parameter  int unsigned DEPTH = ExactDepthDefault,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic            scrub_valid_i,
    input logic [IdxW-1:0] scrub_slot_i,

    input logic             [NumWays-1:0] corr_valid_i,
    input lgs_exact_entry_t [NumWays-1:0] corr_entry_i,

    input  logic             [NumWays-1:0]           eng_req_i,
    input  logic             [NumWays-1:0]           eng_we_i,
    input  logic             [NumWays-1:0][IdxW-1:0] eng_addr_i,
    input  lgs_exact_entry_t [NumWays-1:0]           eng_entry_i,
    output logic                                     stall_o,

    output logic [NumWays-1:0]                 b_req_o,
    output logic [NumWays-1:0]                 b_we_o,
    output logic [NumWays-1:0][      IdxW-1:0] b_addr_o,
    output logic [NumWays-1:0][EntryCodeW-1:0] b_wdata_o
);

  // a scrub read reaches the correction three cycles after it is issued
  localparam int unsigned Track = 3;

  logic [Track-1:0] track_valid_q;
  logic [Track-1:0][IdxW-1:0] track_slot_q;
  logic [Track-1:0][NumWays-1:0] track_hit_q;
  logic [NumWays-1:0] hit_issue;
  logic [Track-2:0][NumWays-1:0] hit_track;

  logic [NumWays-1:0] arrive;
  logic [NumWays-1:0] arrive_q;
  logic [NumWays-1:0] conflict;
  logic [NumWays-1:0] eng_go;
  logic [NumWays-1:0] eng_go_q;
  logic [NumWays-1:0] eng_write;
  logic [NumWays-1:0] fix_write;
  logic [NumWays-1:0][IdxW-1:0] fix_slot;
  lgs_exact_entry_t [NumWays-1:0] fix_entry;
  lgs_exact_entry_t [NumWays-1:0] wr_entry;

  logic [NumWays-1:0] hold_valid_q;
  logic [NumWays-1:0][IdxW-1:0] hold_slot_q;
  lgs_exact_entry_t [NumWays-1:0] hold_entry_q;
  logic [NumWays-1:0] hold_valid_d;
  logic [NumWays-1:0][IdxW-1:0] hold_slot_d;
  lgs_exact_entry_t [NumWays-1:0] hold_entry_d;

  // port b arbitration
  assign arrive   = corr_valid_i & ~track_hit_q[Track-1];
  assign conflict = eng_req_i & hold_valid_q & arrive;
  assign stall_o  = |conflict;
  assign eng_go   = eng_req_i & ~{NumWays{stall_o}};

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      eng_write[w] = eng_go[w] && eng_we_i[w];
      fix_write[w] = !eng_go[w] && (hold_valid_q[w] || arrive[w]);
      fix_slot[w]  = hold_valid_q[w] ? hold_slot_q[w] : track_slot_q[Track-1];
      fix_entry[w] = hold_valid_q[w] ? hold_entry_q[w] : corr_entry_i[w];
    end
  end

  // engine writes to the slot of every scrub read in flight
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      hit_issue[w] = eng_write[w] && eng_addr_i[w] == scrub_slot_i;
      for (int k = 0; k < Track - 1; k++) begin
        hit_track[k][w] = eng_write[w] && eng_addr_i[w] == track_slot_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[Track-2:0], scrub_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    track_slot_q[0] <= scrub_slot_i;
    track_hit_q[0]  <= hit_issue;
    for (int k = 1; k < Track; k++) begin
      track_slot_q[k] <= track_slot_q[k-1];
      track_hit_q[k]  <= track_hit_q[k-1] | hit_track[k-1];
    end
  end

  // waiting correction, one per way
  // a correction that meets an engine access waits here, and the engine
  // stalls only when a second one arrives for the same way
  always_comb begin
    hold_valid_d = hold_valid_q;
    hold_slot_d  = hold_slot_q;
    hold_entry_d = hold_entry_q;
    for (int w = 0; w < NumWays; w++) begin
      if (fix_write[w]) begin
        hold_valid_d[w] = hold_valid_q[w] && arrive[w];
        hold_slot_d[w]  = track_slot_q[Track-1];
        hold_entry_d[w] = corr_entry_i[w];
      end else if (eng_go[w] && hold_valid_q[w]) begin
        hold_valid_d[w] = !(eng_write[w] && eng_addr_i[w] == hold_slot_q[w]);
      end else if (eng_go[w] && arrive[w]) begin
        hold_valid_d[w] = !(eng_write[w] && eng_addr_i[w] == track_slot_q[Track-1]);
        hold_slot_d[w]  = track_slot_q[Track-1];
        hold_entry_d[w] = corr_entry_i[w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      arrive_q     <= '0;
      eng_go_q     <= '0;
    end else begin
      hold_valid_q <= hold_valid_d;
      arrive_q     <= arrive;
      eng_go_q     <= eng_go;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_slot_q  <= hold_slot_d;
    hold_entry_q <= hold_entry_d;
  end

  // port b and encoders
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      b_req_o[w]  = eng_go[w] || fix_write[w];
      b_we_o[w]   = eng_go[w] ? eng_we_i[w] : 1'b1;
      b_addr_o[w] = eng_go[w] ? eng_addr_i[w] : fix_slot[w];
      wr_entry[w] = eng_go[w] ? eng_entry_i[w] : fix_entry[w];
    end
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_enc
    lgs_secded_enc #(
        .DATA_W(EntryW)
    ) u_enc (
        .data_i(wr_entry[w]),
        .code_o(b_wdata_o[w])
    );
  end

  `LGS_ASSERT_KNOWN(FixStallKnown_A, stall_o, clk_i, !rst_ni)
  `LGS_ASSERT(CorrTracked_A, corr_valid_i != '0 |-> track_valid_q[Track-1], clk_i, !rst_ni)
  `LGS_ASSERT(ScrubAfterSweep_A, scrub_valid_i |-> init_done_i, clk_i, !rst_ni)
  // the engine never takes port b of one way in two consecutive cycles, so a
  // waiting correction is written in the next cycle unless another arrives
  `LGS_ASSERT(EngineGap_A, init_done_i |-> (eng_go_q & eng_go) == '0, clk_i, !rst_ni)
  `LGS_ASSERT(StallBackToBack_A, stall_o |-> (conflict & arrive_q) != '0, clk_i, !rst_ni)

  `LGS_COVER(FixHeld_C, (eng_go & arrive) != '0, clk_i, !rst_ni)
  `LGS_COVER(FixCancelled_C, (corr_valid_i & track_hit_q[Track-1]) != '0, clk_i, !rst_ni)
  `LGS_COVER(FixStall_C, stall_o, clk_i, !rst_ni)

endmodule
