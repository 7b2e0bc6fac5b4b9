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

  // header id map and sent bytes, by image bytes
  logic [ImageBytes-1:0] sent;

  for (genvar s = 0; s < CsumSentSlices; s++) begin : g_sent
    lgs_parse_csum_sent u_sent (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .slice_i          (CsumSentSliceW'(s)),
        .cfg_i            (cfg_i),
        .commit_i         (commit_i),
        .out_valid_i      (out_valid_i),
        .out_port_i       (out_port_i),
        .ctrl_valid_i     (ctrl_valid_i),
        .store_epoch_i    (store_epoch_i),
        .store_hdr_valid_i(store_hdr_valid_i),
        .sent_o           (sent[s*CsumSentBytes+:CsumSentBytes])
    );
  end

  // metadata, parse error event and region requests
  lgs_csum_req_t [CsumLevels-1:0]       req;
  lgs_meta_t                            meta;
  logic          [CsumLevels-1:0]       sum_valid;
  logic          [CsumLevels-1:0][15:0] l4_sum;

  lgs_parse_csum_meta u_meta (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_i),
      .out_valid_i (out_valid_i),
      .out_port_i  (out_port_i),
      .ctrl_valid_i(ctrl_valid_i),
      .store_kind_i(store_kind_i),
      .store_csum_i(store_csum_i),
      .meta_i      (slot_i.meta),
      .perr_evt_i  (perr_evt_i),
      .req_o       (req),
      .meta_o      (meta),
      .perr_evt_o  (perr_evt_o)
  );

  // phv, one slice per leaf
  logic [PhvW-1:0] phv_in;
  logic [PhvW-1:0] phv_out;

  assign phv_in = slot_i.phv;

  for (genvar s = 0; s < CsumHoldSlices; s++) begin : g_slice
    lgs_parse_csum_slice u_slice (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .phv_i (phv_in[s*CsumHoldW+:CsumHoldW]),
        .phv_o (phv_out[s*CsumHoldW+:CsumHoldW])
    );
  end

  // region sums of every level from its l4 header on, over the sent bytes of the slot
  logic [ImageBytes-1:0][7:0] image;

  // a w container holds its lowest image byte in its most significant bits
  for (genvar k = 0; k < ImageBytes; k++) begin : g_image
    assign image[k] = slot_i.phv.w[k/4][31-8*(k%4)-:8];
  end

  for (genvar level = 0; level < CsumLevels; level++) begin : g_level
    lgs_parse_region u_region (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (req[level].valid),
        .image_i   (image),
        .sent_i    (sent),
        .start_i   (req[level].start),
        .skip_i    (req[level].skip),
        .addr_sum_i(req[level].addr_sum),
        .valid_o   (sum_valid[level]),
        .sum_o     (l4_sum[level])
    );
  end

  // the sums come straight from the region registers, zero for a level without l4 header
  always_comb begin
    slot_o.meta = meta;
    for (int unsigned level = 0; level < CsumLevels; level++) begin
      slot_o.meta.csum[level].l4_sum = l4_sum[level];
    end
    slot_o.phv = lgs_phv_t'(phv_out);
  end

`ifndef SYNTHESIS
  // epoch and header bits of the released entry, a cycle later
  logic [  NumPorts-1:0] port_sel;
  logic                  epoch_q;
  logic [NumHeaders-1:0] hdr_valid_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_sel[p] = out_valid_i && !ctrl_valid_i && (out_port_i == PortW'(p));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= 1'b0;
      hdr_valid_q <= '0;
    end else begin
      epoch_q     <= |(store_epoch_i & port_sel);
      hdr_valid_q <= store_hdr_valid_i[out_port_i] & {NumHeaders{|port_sel}};
    end
  end
`endif

  // the sent slices take the epoch and header bits from the store, which must be those that
  // the arbiter registers for the slot
  `LGS_ASSERT(SelectOfSlot_A, {epoch_q, hdr_valid_q} == {slot_i.meta.epoch, slot_i.meta.hdr_valid},
              clk_i, !rst_ni)
  for (genvar level = 0; level < CsumLevels; level++) begin : g_level_assert
    `LGS_ASSERT(SumAligned_A,
                sum_valid[level] == ((slot_o.meta.kind inside {SlotPkt, SlotDrop, SlotPunt}) &&
                (slot_o.meta.csum[level].l4_kind != L4None)),
                clk_i, !rst_ni)
  end
  `LGS_ASSERT_INIT(
      WholeSlices_A,
      CsumHoldSlices * CsumHoldW == PhvW && CsumSentSlices * CsumSentBytes == ImageBytes)

endmodule
