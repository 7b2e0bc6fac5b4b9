`include "lgs_assert.svh"

module lgs_parse_csum_sent
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic        [CsumSentSliceW-1:0]                 slice_i,
    input  lgs_cfg_wr_t                                      cfg_i,
    input  lgs_commit_t                                      commit_i,
    input  logic                                             out_valid_i,
    input  logic        [         PortW-1:0]                 out_port_i,
    input  logic                                             ctrl_valid_i,
    input  logic        [      NumPorts-1:0]                 store_epoch_i,
    input  logic        [      NumPorts-1:0][NumHeaders-1:0] store_hdr_valid_i,
    output logic        [ CsumSentBytes-1:0]                 sent_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned IdsPerEntry = CfgDataW / HdrIdW;
  localparam int unsigned IdEntries = ImageBytes / IdsPerEntry;
  localparam int unsigned IdEntryW = $clog2(IdEntries);
  localparam int unsigned SliceEntries = CsumSentBytes / IdsPerEntry;
  localparam int unsigned SliceEntryW = $clog2(SliceEntries);

  typedef logic [CsumSentBytes-1:0][HdrIdW-1:0] hdr_map_t;

  // A copy of the deparser's header id entries of this slice's image bytes, written and
  // loaded as the deparser's own banks are, so that the sums count the bytes that the
  // deparser would send.
  hdr_map_t             map_shadow_q;
  hdr_map_t [Banks-1:0] map_bank_q;
  logic                 map_write;
  logic     [      3:0] unused_cfg;

  assign unused_cfg = {cfg_i.last, commit_i.parse_load, commit_i.switch_epoch, ^cfg_i.stage};
  assign map_write = cfg_i.valid && (cfg_i.target == CfgDeparseHdrId)
                     && (cfg_i.index < CfgIndexW'(IdEntries)) && (cfg_i.chunk == '0)
                     && (cfg_i.index[IdEntryW-1:SliceEntryW] == slice_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_shadow_q <= '0;
      map_bank_q   <= '0;
    end else begin
      if (map_write) begin
        map_shadow_q[IdsPerEntry*cfg_i.index[SliceEntryW-1:0]+:IdsPerEntry] <= cfg_i.data;
      end
      if (commit_i.load) begin
        map_bank_q[commit_i.bank] <= map_shadow_q;
      end
    end
  end

  // released entry, by an and-or over the decoded port
  logic [  NumPorts-1:0] port_sel;
  logic                  epoch;
  logic [NumHeaders-1:0] hdr_valid;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_sel[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
  end

  always_comb begin
    epoch     = 1'b0;
    hdr_valid = '0;
    for (int p = 0; p < NumPorts; p++) begin
      epoch |= store_epoch_i[p] && port_sel[p];
      hdr_valid |= store_hdr_valid_i[p] & {NumHeaders{port_sel[p]}};
    end
  end

  // sent bytes, a cycle ahead of the slot
  logic [CsumSentBytes-1:0] sent;
  logic [CsumSentBytes-1:0] sent_q;

  always_comb begin
    for (int unsigned k = 0; k < CsumSentBytes; k++) begin
      sent[k] = hdr_valid[map_bank_q[epoch][k]];
    end
  end

  // the mask is reset only so that the output is known after reset, as the region ignores it
  // while idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent;
    end
  end

  assign sent_o = sent_q;

`ifndef SYNTHESIS
  // mask of the released entry through the banks as they stand when its slot is registered
  logic                     epoch_q;
  logic [   NumHeaders-1:0] hdr_valid_q;
  logic [CsumSentBytes-1:0] slot_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= 1'b0;
      hdr_valid_q <= '0;
    end else begin
      epoch_q     <= epoch;
      hdr_valid_q <= hdr_valid;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CsumSentBytes; k++) begin
      slot_sent[k] = hdr_valid_q[map_bank_q[epoch_q][k]];
    end
  end
`endif

  `LGS_ASSERT(SentOfSlot_A, sent_q == slot_sent, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WriteDuringLoad_A, commit_i.load && map_write, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(WholeEntries_A, IdsPerEntry * HdrIdW == CfgDataW)
  `LGS_ASSERT_INIT(SliceEntries_A, SliceEntries * IdsPerEntry == CsumSentBytes && SliceEntries > 1)

endmodule
