`include "lgs_assert.svh"

module lgs_deparse_cfg
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  lgs_cfg_wr_t                                                    cfg_i,
    input  lgs_commit_t                                                    commit_i,
    output logic                                                           commit_busy_o,
    output logic                [CfgBanks-1:0][ImageBytes-1:0][HdrIdW-1:0] hdr_id_o,
    output lgs_deparse_global_t [CfgBanks-1:0]                             global_o
);

  localparam int unsigned NumBanks = CfgBanks;

  lgs_deparse_hdr_entry_t [HdrIdEntries-1:0]                   hdr_shadow_q;
  lgs_deparse_hdr_entry_t [    NumBanks-1:0][HdrIdEntries-1:0] hdr_bank_q;
  lgs_deparse_global_t                                         global_shadow_q;
  lgs_deparse_global_t    [    NumBanks-1:0]                   global_bank_q;
  logic                                                        busy_q;

  logic                                                        hdr_write;
  logic                                                        global_write;
  logic                                                        unused_fields;

  assign unused_fields = ^{cfg_i.stage, commit_i.switch_epoch, commit_i.parse_load};

  assign hdr_write = cfg_i.valid && (cfg_i.target == CfgDeparseHdrId)
                     && (cfg_i.index < CfgIndexW'(HdrIdEntries)) && (cfg_i.chunk == '0);
  assign global_write = cfg_i.valid && (cfg_i.target == CfgDeparseGlobal)
                        && (cfg_i.index == '0) && (cfg_i.chunk == '0);

  // shadow, then the bank that no packet uses on a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_shadow_q    <= '0;
      hdr_bank_q      <= '0;
      global_shadow_q <= '0;
      global_bank_q   <= '0;
      busy_q          <= 1'b0;
    end else begin
      if (hdr_write) begin
        hdr_shadow_q[cfg_i.index[$clog2(HdrIdEntries)-1:0]] <= cfg_i.data;
      end
      if (global_write) begin
        global_shadow_q <= cfg_i.data;
      end
      if (commit_i.load) begin
        hdr_bank_q[commit_i.bank]    <= hdr_shadow_q;
        global_bank_q[commit_i.bank] <= global_shadow_q;
      end
      busy_q <= commit_i.load;
    end
  end

  assign commit_busy_o = busy_q;
  assign hdr_id_o      = hdr_bank_q;
  assign global_o      = global_bank_q;

  `LGS_ASSERT_NEVER(WriteDuringLoad_A, commit_i.load && (hdr_write || global_write), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(ChunkedEntry_A, (hdr_write || global_write) && !cfg_i.last, clk_i, !rst_ni)

endmodule
