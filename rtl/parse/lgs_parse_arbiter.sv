`include "lgs_assert.svh"

module lgs_parse_arbiter
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             out_valid_i,
    input  logic              [   PortW-1:0] out_port_i,
    input  logic                             ctrl_valid_i,
    input  lgs_ctrl_req_t                    ctrl_i,
    input  lgs_parse_result_t [NumPorts-1:0] rdata_i,
    output lgs_slot_t                        slot_o,
    output lgs_perr_evt_t                    perr_evt_o
);

  localparam int unsigned PaddedW = ArbiterSlices * ArbiterSliceW;

  // control slot fields
  lgs_ctrl_slot_t ctrl_slot;
  lgs_phv_t       ctrl_phv;

  always_comb begin
    ctrl_slot.stage  = ctrl_i.stage;
    ctrl_slot.op     = ctrl_i.op;
    ctrl_slot.array  = ctrl_i.array;
    ctrl_slot.clear  = ctrl_i.clear;
    ctrl_slot.index  = ctrl_i.index;
    ctrl_slot.status = StOk;
    ctrl_phv         = '0;
    for (int i = 0; i < CtrlOperandW / 32; i++) begin
      ctrl_phv.w[CtrlOperandW0+i] = ctrl_i.operand[32*i+:32];
    end
  end

  // entry fields above the phv
  lgs_parse_info_t [NumPorts-1:0] info;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      info[p].kind        = rdata_i[p].kind;
      info[p].epoch       = rdata_i[p].epoch;
      info[p].port        = rdata_i[p].port;
      info[p].policy      = rdata_i[p].policy;
      info[p].hdr_valid   = rdata_i[p].hdr_valid;
      info[p].perr        = rdata_i[p].perr;
      info[p].payload_off = rdata_i[p].payload_off;
      info[p].frame_len   = rdata_i[p].frame_len;
      info[p].buf_ptr     = rdata_i[p].buf_ptr;
      info[p].ts_ingress  = rdata_i[p].ts_ingress;
      info[p].csum        = rdata_i[p].csum;
    end
  end

  // metadata and parse error event
  lgs_meta_t meta;

  lgs_parse_arbiter_meta u_meta (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .out_valid_i (out_valid_i),
      .out_port_i  (out_port_i),
      .ctrl_valid_i(ctrl_valid_i),
      .ctrl_scrub_i(ctrl_i.scrub),
      .ctrl_i      (ctrl_slot),
      .info_i      (info),
      .meta_o      (meta),
      .perr_evt_o  (perr_evt_o)
  );

  // phv, one slice per leaf
  logic [NumPorts-1:0][PaddedW-1:0] phv_in;
  logic [ PaddedW-1:0]              ctrl_in;
  logic [ PaddedW-1:0]              phv_out;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign phv_in[p] = PaddedW'(rdata_i[p].phv);
  end

  assign ctrl_in = PaddedW'(ctrl_phv);

  for (genvar s = 0; s < ArbiterSlices; s++) begin : g_slice
    logic [NumPorts-1:0][ArbiterSliceW-1:0] slice_in;

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign slice_in[p] = phv_in[p][s*ArbiterSliceW+:ArbiterSliceW];
    end

    lgs_parse_arbiter_slice u_slice (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .out_valid_i (out_valid_i),
        .out_port_i  (out_port_i),
        .ctrl_valid_i(ctrl_valid_i),
        .rdata_i     (slice_in),
        .ctrl_i      (ctrl_in[s*ArbiterSliceW+:ArbiterSliceW]),
        .phv_o       (phv_out[s*ArbiterSliceW+:ArbiterSliceW])
    );
  end

  if (PaddedW > PhvW) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^phv_out[PaddedW-1:PhvW];
  end

  assign slot_o.meta = meta;
  assign slot_o.phv  = lgs_phv_t'(phv_out[PhvW-1:0]);

  // slot phv against the selected source
  logic     [CtrlOperandW-1:0] slot_operand;
  lgs_phv_t                    released_phv;

  assign slot_operand = slot_o.phv.w[CtrlOperandW0+:CtrlOperandW/32];
  assign released_phv = rdata_i[out_port_i].phv;

  `LGS_ASSERT(CtrlOperand_A, ctrl_valid_i |=> slot_operand == $past(ctrl_i.operand), clk_i, !rst_ni)
  `LGS_ASSERT(PhvRelease_A, out_valid_i && !ctrl_valid_i |=> slot_o.phv == $past(released_phv),
              clk_i, !rst_ni)

endmodule
