`include "lgs_assert.svh"

module lgs_stage_out
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  lgs_meta_t                                  meta_i,
    input  logic                                       own_i,
    input  lgs_phv_t                                   phv_i,
    input  logic               [ NumHeaders-1:0]       hdr_set_i,
    input  logic               [ NumHeaders-1:0]       hdr_clear_i,
    input  lgs_stateful_dest_t                         dest_i,
    input  logic               [    NumSalu-1:0]       salu_valid_i,
    input  logic               [    NumSalu-1:0][31:0] salu_value_i,
    input  logic                                       color_valid_i,
    input  logic               [     ColorW-1:0]       color_i,
    input  logic               [CtrlResultW-1:0]       ctrl_result_i,
    input  lgs_status_e                                ctrl_status_i,
    output lgs_slot_t                                  slot_o
);

  function automatic lgs_phv_t write_container(lgs_phv_t phv, lgs_cnt_id_t id, logic [31:0] value);
    unique case (id.cls)
      CntB:    phv.b[id.idx] = value[7:0];
      CntH:    phv.h[id.idx] = value[15:0];
      CntW:    phv.w[id.idx] = value;
      default: ;
    endcase
    return phv;
  endfunction

  // stateful results after the operations, meter colour last, then the
  // result of a control slot of this stage
  lgs_slot_t slot_d;

  always_comb begin
    slot_d.meta = meta_i;
    slot_d.phv  = phv_i;
    if (meta_i.kind == SlotPkt) begin
      slot_d.meta.hdr_valid = (meta_i.hdr_valid & ~hdr_clear_i) | hdr_set_i;
    end
    for (int unsigned a = 0; a < NumSalu; a++) begin
      if (dest_i.salu_en[a] && salu_valid_i[a]) begin
        slot_d.phv = write_container(slot_d.phv, dest_i.salu_dst[a], salu_value_i[a]);
      end
    end
    if (dest_i.color_en && color_valid_i) begin
      slot_d.phv = write_container(slot_d.phv, dest_i.color_dst, 32'(color_i));
    end
    if (own_i) begin
      slot_d.meta.ctrl.status = ctrl_status_i;
      slot_d.phv.w[CtrlResultW0+:CtrlResultW/32] = ctrl_result_i;
    end
  end

  lgs_meta_t meta_q;
  lgs_phv_t  phv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      meta_q <= slot_d.meta;
    end
  end

  always_ff @(posedge clk_i) begin
    phv_q <= slot_d.phv;
  end

  assign slot_o = {meta_q, phv_q};

  `LGS_ASSERT(SaluResult_A, (dest_i.salu_en & ~salu_valid_i) == '0, clk_i, !rst_ni)
  `LGS_ASSERT(ColorResult_A, dest_i.color_en |-> color_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT(OwnIsCtrl_A, own_i |-> meta_i.kind == SlotCtrl, clk_i, !rst_ni)

endmodule
