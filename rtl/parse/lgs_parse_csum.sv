`include "lgs_assert.svh"

module lgs_parse_csum
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic        [TimeW-1:0] time_i,
    input lgs_cfg_wr_t             cfg_i,
    input lgs_commit_t             commit_i,

    // store read data of the release that the arbiter registers in this cycle
    input logic                                          out_valid_i,
    input logic           [   PortW-1:0]                 out_port_i,
    input logic                                          ctrl_valid_i,
    input lgs_slot_kind_e [NumPorts-1:0]                 store_kind_i,
    input logic           [NumPorts-1:0]                 store_epoch_i,
    input logic           [NumPorts-1:0][NumHeaders-1:0] store_hdr_valid_i,
    input lgs_csum_info_t [NumPorts-1:0]                 store_csum_i,

    // arbiter output register
    input  lgs_slot_t     slot_i,
    input  lgs_perr_evt_t perr_evt_i,
    output lgs_slot_t     slot_o,
    output lgs_perr_evt_t perr_evt_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned IdsPerEntry = CfgDataW / HdrIdW;
  localparam int unsigned IdEntries = ImageBytes / IdsPerEntry;
  localparam int unsigned Depth = CsumRegionLatency;

  typedef logic [ImageBytes-1:0][HdrIdW-1:0] hdr_map_t;

  typedef struct packed {
    lgs_slot_t     slot;
    lgs_perr_evt_t perr_evt;
  } held_t;

  typedef struct packed {
    logic        valid;
    logic [7:0]  start;
    logic [7:0]  skip;
    logic [15:0] addr_sum;
  } region_req_t;

  // A copy of the deparser's header id entries, written and loaded as the deparser's own
  // banks are, so that the sums count the bytes that the deparser would send.
  hdr_map_t             map_shadow_q;
  hdr_map_t [Banks-1:0] map_bank_q;
  logic                 map_write;
  logic     [      3:0] unused_cfg;

  assign unused_cfg = {cfg_i.last, commit_i.parse_load, commit_i.switch_epoch, ^cfg_i.stage};
  assign map_write = cfg_i.valid && (cfg_i.target == CfgDeparseHdrId)
                     && (cfg_i.index < CfgIndexW'(IdEntries)) && (cfg_i.chunk == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_shadow_q <= '0;
      map_bank_q   <= '0;
    end else begin
      if (map_write) begin
        map_shadow_q[IdsPerEntry*cfg_i.index[$clog2(IdEntries)-1:0]+:IdsPerEntry] <= cfg_i.data;
      end
      if (commit_i.load) begin
        map_bank_q[commit_i.bank] <= map_shadow_q;
      end
    end
  end

  // released entry, by an and-or over the decoded port
  logic           [              NumPorts-1:0] port_sel;
  logic           [$bits(lgs_slot_kind_e)-1:0] kind;
  logic                                        epoch;
  logic           [            NumHeaders-1:0] hdr_valid;
  lgs_csum_info_t                              csum;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_sel[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
  end

  always_comb begin
    kind      = '0;
    epoch     = 1'b0;
    hdr_valid = '0;
    csum      = '0;
    for (int p = 0; p < NumPorts; p++) begin
      kind |= store_kind_i[p] & {$bits(lgs_slot_kind_e) {port_sel[p]}};
      epoch |= store_epoch_i[p] && port_sel[p];
      hdr_valid |= store_hdr_valid_i[p] & {NumHeaders{port_sel[p]}};
      csum |= store_csum_i[p] & {$bits(lgs_csum_info_t) {port_sel[p]}};
    end
  end

  // sent bytes and region requests, a cycle ahead of the slot
  logic        [ImageBytes-1:0] sent;
  logic        [ImageBytes-1:0] sent_q;
  logic                         frame;
  region_req_t [CsumLevels-1:0] req;
  region_req_t [CsumLevels-1:0] req_q;

  assign frame = lgs_slot_kind_e'(kind) inside {SlotPkt, SlotDrop, SlotPunt};

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      sent[k] = hdr_valid[map_bank_q[epoch][k]];
    end
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      req[level].valid = frame && (csum[level].l4_kind != L4None);
      req[level].start = csum[level].l4_off;
      req[level].skip = csum[level].l4_off + ((csum[level].l4_kind == L4Tcp) ? 8'd16 : 8'd6);
      req[level].addr_sum = csum[level].l4_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req;
    end
  end

  always_ff @(posedge clk_i) begin
    sent_q <= sent;
  end

  // the slot waits beside the region sums
  held_t [Depth-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Depth; s++) begin
        held_q[s] <= '0;
      end
    end else begin
      held_q[0] <= '{slot: slot_i, perr_evt: perr_evt_i};
      for (int s = 1; s < Depth; s++) begin
        held_q[s] <= held_q[s-1];
      end
      held_q[Depth-1].slot.meta.ts_pipe <= time_i;
    end
  end

  // region sums of every level from its l4 header on, over the sent bytes of the slot
  logic [ImageBytes-1:0][ 7:0] image;
  logic [CsumLevels-1:0]       sum_valid;
  logic [CsumLevels-1:0][15:0] l4_sum;

  // a w container holds its lowest image byte in its most significant bits
  for (genvar k = 0; k < ImageBytes; k++) begin : g_image
    assign image[k] = slot_i.phv.w[k/4][31-8*(k%4)-:8];
  end

  for (genvar level = 0; level < CsumLevels; level++) begin : g_level
    lgs_parse_region u_region (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (req_q[level].valid),
        .image_i   (image),
        .sent_i    (sent_q),
        .start_i   (req_q[level].start),
        .skip_i    (req_q[level].skip),
        .addr_sum_i(req_q[level].addr_sum),
        .valid_o   (sum_valid[level]),
        .sum_o     (l4_sum[level])
    );
  end

  // the sums come straight from the region registers, zero for a level without l4 header
  always_comb begin
    slot_o = held_q[Depth-1].slot;
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      slot_o.meta.csum[level].l4_sum = l4_sum[level];
    end
  end

  assign perr_evt_o = held_q[Depth-1].perr_evt;

`ifndef SYNTHESIS
  // mask and requests of the slot that the arbiter registered, as its own fields give them
  logic        [ImageBytes-1:0] slot_sent;
  region_req_t [CsumLevels-1:0] slot_req;

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      slot_sent[k] = slot_i.meta.hdr_valid[map_bank_q[slot_i.meta.epoch][k]];
    end
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      slot_req[level].valid = (slot_i.meta.kind inside {SlotPkt, SlotDrop, SlotPunt}) &&
          (slot_i.meta.csum[level].l4_kind != L4None);
      slot_req[level].start = slot_i.meta.csum[level].l4_off;
      slot_req[level].skip = slot_i.meta.csum[level].l4_off +
          ((slot_i.meta.csum[level].l4_kind == L4Tcp) ? 8'd16 : 8'd6);
      slot_req[level].addr_sum = slot_i.meta.csum[level].l4_sum;
      if (!slot_req[level].valid) begin
        slot_req[level]       = req_q[level];
        slot_req[level].valid = 1'b0;
      end
    end
  end
`endif

  `LGS_ASSERT(SentOfSlot_A, sent_q == slot_sent, clk_i, !rst_ni)
  `LGS_ASSERT(ReqOfSlot_A, req_q == slot_req, clk_i, !rst_ni)
  for (genvar level = 0; level < CsumLevels; level++) begin : g_level_assert
    `LGS_ASSERT(SumAligned_A,
                sum_valid[level] == ((held_q[Depth-1].slot.meta.kind inside
                {SlotPkt, SlotDrop, SlotPunt}) &&
                (held_q[Depth-1].slot.meta.csum[level].l4_kind != L4None)),
                clk_i, !rst_ni)
  end
  `LGS_ASSERT_NEVER(WriteDuringLoad_A, commit_i.load && map_write, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(WholeEntries_A, IdsPerEntry * HdrIdW == CfgDataW)
  `LGS_ASSERT(PipeTimeRises_A, slot_o.meta.kind != SlotNone && $past(slot_o.meta.kind)
                               != SlotNone |-> slot_o.meta.ts_pipe != $past(slot_o.meta.ts_pipe),
              clk_i, !rst_ni)

endmodule
