`include "lgs_assert.svh"

module lgs_parse_csum_meta
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TimeW-1:0] time_i,

    // store read data of the release that the arbiter registers in this cycle
    input logic                          out_valid_i,
    input logic           [   PortW-1:0] out_port_i,
    input logic                          ctrl_valid_i,
    input lgs_slot_kind_e [NumPorts-1:0] store_kind_i,
    input lgs_csum_info_t [NumPorts-1:0] store_csum_i,

    // arbiter output register
    input lgs_meta_t     meta_i,
    input lgs_perr_evt_t perr_evt_i,

    output lgs_csum_req_t [CsumLevels-1:0] req_o,
    output lgs_meta_t                      meta_o,
    output lgs_perr_evt_t                  perr_evt_o
);

  localparam int unsigned Depth = CsumRegionLatency;

  typedef struct packed {
    lgs_meta_t     meta;
    lgs_perr_evt_t perr_evt;
  } held_t;

  // released entry, by an and-or over the decoded port
  logic           [              NumPorts-1:0] port_sel;
  logic           [$bits(lgs_slot_kind_e)-1:0] kind;
  lgs_csum_info_t                              csum;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_sel[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
  end

  always_comb begin
    kind = '0;
    csum = '0;
    for (int p = 0; p < NumPorts; p++) begin
      kind |= store_kind_i[p] & {$bits(lgs_slot_kind_e) {port_sel[p]}};
      csum |= store_csum_i[p] & {$bits(lgs_csum_info_t) {port_sel[p]}};
    end
  end

  // region requests, a cycle ahead of the slot
  lgs_csum_req_t [CsumLevels-1:0] req;
  lgs_csum_req_t [CsumLevels-1:0] req_q;
  logic                           frame;

  assign frame = lgs_slot_kind_e'(kind) inside {SlotPkt, SlotDrop, SlotPunt};

  always_comb begin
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

  assign req_o = req_q;

  // The slot waits beside the region sums. Its address sums are held as zero, because the
  // parent puts the region sums in their place, and the leaf then passes no sum through.
  lgs_meta_t             meta;
  held_t     [Depth-1:0] held_q;

  always_comb begin
    meta = meta_i;
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      meta.csum[level].l4_sum = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Depth; s++) begin
        held_q[s] <= '0;
      end
    end else begin
      held_q[0] <= '{meta: meta, perr_evt: perr_evt_i};
      for (int s = 1; s < Depth; s++) begin
        held_q[s] <= held_q[s-1];
      end
      held_q[Depth-1].meta.ts_pipe <= time_i;
    end
  end

  assign meta_o     = held_q[Depth-1].meta;
  assign perr_evt_o = held_q[Depth-1].perr_evt;

`ifndef SYNTHESIS
  // requests of the slot that the arbiter registered, as its own fields give them
  lgs_csum_req_t [CsumLevels-1:0] slot_req;

  always_comb begin
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      slot_req[level].valid = (meta_i.kind inside {SlotPkt, SlotDrop, SlotPunt}) &&
          (meta_i.csum[level].l4_kind != L4None);
      slot_req[level].start = meta_i.csum[level].l4_off;
      slot_req[level].skip = meta_i.csum[level].l4_off +
          ((meta_i.csum[level].l4_kind == L4Tcp) ? 8'd16 : 8'd6);
      slot_req[level].addr_sum = meta_i.csum[level].l4_sum;
      if (!slot_req[level].valid) begin
        slot_req[level]       = req_q[level];
        slot_req[level].valid = 1'b0;
      end
    end
  end
`endif

  `LGS_ASSERT(ReqOfSlot_A, req_q == slot_req, clk_i, !rst_ni)
  `LGS_ASSERT(PipeTimeRises_A, meta_o.kind != SlotNone && $past(meta_o.kind)
                               != SlotNone |-> meta_o.ts_pipe != $past(meta_o.ts_pipe), clk_i,
              !rst_ni)

endmodule
