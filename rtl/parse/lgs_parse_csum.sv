`include "lgs_assert.svh"

module lgs_parse_csum
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic          [TimeW-1:0] time_i,
    input  lgs_slot_t                 slot_i,
    input  lgs_perr_evt_t             perr_evt_i,
    output lgs_slot_t                 slot_o,
    output lgs_perr_evt_t             perr_evt_o
);

  typedef struct packed {
    lgs_slot_t     slot;
    lgs_perr_evt_t perr_evt;
  } held_t;

  // region sum of every level from its l4 header on, without its own checksum field
  logic [CsumLevels-1:0]       sum_valid;
  logic [CsumLevels-1:0][15:0] region;
  logic                        frame;
  logic [ImageBytes-1:0][ 7:0] image;

  assign frame = slot_i.meta.kind inside {SlotPkt, SlotDrop, SlotPunt};

  // a w container holds its lowest image byte in its most significant bits
  for (genvar k = 0; k < ImageBytes; k++) begin : g_image
    assign image[k] = slot_i.phv.w[k/4][31-8*(k%4)-:8];
  end

  for (genvar k = 0; k < CsumLevels; k++) begin : g_level
    // the ip fields and the address sum are not needed for the region
    /* verilator lint_off UNUSEDSIGNAL */
    lgs_csum_level_t       level;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            [7:0] skip;

    assign level = slot_i.meta.csum[k];
    assign skip  = level.l4_off + ((level.l4_kind == L4Tcp) ? 8'd16 : 8'd6);

    lgs_parse_region u_region (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(frame && (level.l4_kind != L4None)),
        .image_i(image),
        .start_i(level.l4_off),
        .skip_i (skip),
        .valid_o(sum_valid[k]),
        .sum_o  (region[k])
    );
  end

  // the slot waits beside the region sums
  held_t [CsumRegionLatency-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q[0] <= '{slot: slot_i, perr_evt: perr_evt_i};
      for (int s = 1; s < CsumRegionLatency; s++) begin
        held_q[s] <= held_q[s-1];
      end
    end
  end

  // l4 sums and the pipeline time
  held_t out_d;
  held_t out_q;

  always_comb begin
    out_d = held_q[CsumRegionLatency-1];
    for (int k = 0; k < CsumLevels; k++) begin
      if (out_d.slot.meta.csum[k].l4_kind == L4None) begin
        out_d.slot.meta.csum[k].l4_sum = '0;
      end else begin
        out_d.slot.meta.csum[k].l4_sum =
            lgs_csum_fold(CsumRawW'(out_d.slot.meta.csum[k].l4_sum) + CsumRawW'(region[k]));
      end
    end
    out_d.slot.meta.ts_pipe = time_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  assign slot_o     = out_q.slot;
  assign perr_evt_o = out_q.perr_evt;

  for (genvar k = 0; k < CsumLevels; k++) begin : g_level_assert
    `LGS_ASSERT(SumAligned_A,
                sum_valid[k] == ((held_q[CsumRegionLatency-1].slot.meta.kind inside
                {SlotPkt, SlotDrop, SlotPunt}) &&
                (held_q[CsumRegionLatency-1].slot.meta.csum[k].l4_kind != L4None)),
                clk_i, !rst_ni)
  end
  `LGS_ASSERT(PipeTimeRises_A, slot_o.meta.kind != SlotNone && $past(slot_o.meta.kind)
                               != SlotNone |-> slot_o.meta.ts_pipe != $past(slot_o.meta.ts_pipe),
              clk_i, !rst_ni)

endmodule
