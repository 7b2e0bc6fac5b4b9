`include "lgs_assert.svh"

module lgs_parse_csum
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic          [TimeW-1:0] time_i,
    input  lgs_cfg_wr_t               cfg_i,
    input  lgs_commit_t               commit_i,
    input  lgs_slot_t                 slot_i,
    input  lgs_perr_evt_t             perr_evt_i,
    output lgs_slot_t                 slot_o,
    output lgs_perr_evt_t             perr_evt_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned IdsPerEntry = CfgDataW / HdrIdW;
  localparam int unsigned IdEntries = ImageBytes / IdsPerEntry;
  localparam int unsigned Depth = CsumRegionLatency + 1;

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

  // sent bytes and region requests of the arriving slot
  hdr_map_t                     map;
  logic        [ImageBytes-1:0] sent;
  logic        [ImageBytes-1:0] sent_q;
  logic                         frame;
  region_req_t [CsumLevels-1:0] req;
  region_req_t [CsumLevels-1:0] req_q;

  assign map   = map_bank_q[slot_i.meta.epoch];
  assign frame = slot_i.meta.kind inside {SlotPkt, SlotDrop, SlotPunt};

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      sent[k] = slot_i.meta.hdr_valid[map[k]];
    end
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      req[level].valid = frame && (slot_i.meta.csum[level].l4_kind != L4None);
      req[level].start = slot_i.meta.csum[level].l4_off;
      req[level].skip = slot_i.meta.csum[level].l4_off
                        + ((slot_i.meta.csum[level].l4_kind == L4Tcp) ? 8'd16 : 8'd6);
      req[level].addr_sum = slot_i.meta.csum[level].l4_sum;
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

  // region sums of every level from its l4 header on, over the sent bytes
  logic [ImageBytes-1:0][ 7:0] image;
  logic [CsumLevels-1:0]       sum_valid;
  logic [CsumLevels-1:0][15:0] l4_sum;

  // a w container holds its lowest image byte in its most significant bits
  for (genvar k = 0; k < ImageBytes; k++) begin : g_image
    assign image[k] = held_q[0].slot.phv.w[k/4][31-8*(k%4)-:8];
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
