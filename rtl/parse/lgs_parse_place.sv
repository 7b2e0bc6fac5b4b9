`include "lgs_assert.svh"

module lgs_parse_place
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  lgs_parse_apply_t  apply_i,
    output lgs_parse_update_t update_o,
    output lgs_parse_write_t  write_o
);

  logic              [     RunMaxBytes-1:0][ 7:0] run_data_i;
  logic              [         RunLenW-1:0]       run_bytes_i;
  logic              [            DstW-1:0]       dst_i;
  logic              [NumFieldExtracts-1:0]       fx_en_i;
  lgs_cnt_id_t       [NumFieldExtracts-1:0]       fx_dst_i;
  logic              [NumFieldExtracts-1:0][31:0] fx_value_i;
  lgs_parse_write_t                               write_d;
  lgs_parse_write_t                               write_q;
  lgs_parse_update_t                              update_d;
  lgs_parse_update_t                              update_q;

  assign run_data_i  = apply_i.run_data;
  assign run_bytes_i = apply_i.run_bytes;
  assign dst_i       = apply_i.dst;
  assign fx_en_i     = apply_i.fx_en;
  assign fx_dst_i    = apply_i.fx_dst;
  assign fx_value_i  = apply_i.fx_value;

  localparam int unsigned Levels = $clog2(ImageBytes);

  typedef struct packed {
    logic       en;
    logic [7:0] data;
  } lane_t;

  // run bytes with their enables
  lane_t [RunMaxBytes-1:0] lanes;

  always_comb begin
    for (int i = 0; i < RunMaxBytes; i++) begin
      lanes[i].en   = RunLenW'(i) < run_bytes_i;
      lanes[i].data = run_data_i[i];
    end
  end

  // the run moves up by the smallest step first, so each level is only as wide as the
  // bytes it can reach, and bytes pushed past the image are dropped
  for (genvar b = 0; b < Levels; b++) begin : g_level
    localparam int unsigned InWidth = (b == 0) ? RunMaxBytes :
        ((RunMaxBytes + (1 << b) - 1 > ImageBytes) ? ImageBytes : RunMaxBytes + (1 << b) - 1);
    localparam int unsigned Width = (RunMaxBytes + (2 << b) - 1 > ImageBytes) ? ImageBytes :
        RunMaxBytes + (2 << b) - 1;

    lane_t [InWidth-1:0] src;
    lane_t [  Width-1:0] moved;

    if (b == 0) begin : g_first
      assign src = lanes;
    end else begin : g_next
      assign src = g_level[b-1].moved;
    end

    for (genvar i = 0; i < Width; i++) begin : g_byte
      lane_t kept;
      lane_t shifted;

      if (i < InWidth) begin : g_kept
        assign kept = src[i];
      end else begin : g_kept_none
        assign kept = '0;
      end
      if (i >= (1 << b) && i - (1 << b) < InWidth) begin : g_shifted
        assign shifted = src[i-(1<<b)];
      end else begin : g_shifted_none
        assign shifted = '0;
      end
      assign moved[i] = dst_i[b] ? shifted : kept;
    end
  end

  // a run that starts past the image writes nothing
  logic run_inside;

  assign run_inside = dst_i < DstW'(ImageBytes);

  // field extracts on top of the run, per container, later extracts win
  always_comb begin
    for (int w = 0; w < NumW; w++) begin
      logic [31:0] data;
      logic [ 3:0] en;
      for (int b = 0; b < 4; b++) begin
        en[b]           = run_inside && g_level[Levels-1].moved[4*w+b].en;
        data[31-8*b-:8] = g_level[Levels-1].moved[4*w+b].data;
      end
      for (int f = 0; f < NumFieldExtracts; f++) begin
        if (fx_en_i[f] && (fx_dst_i[f].cls == CntW) && (fx_dst_i[f].idx == 6'(w))) begin
          en   = '1;
          data = fx_value_i[f];
        end
      end
      for (int b = 0; b < 4; b++) begin
        write_d.img_en[4*w+b]   = en[b];
        write_d.img_data[4*w+b] = data[31-8*b-:8];
      end
    end
    for (int i = 0; i < NumH; i++) begin
      write_d.h_en[i]   = 1'b0;
      write_d.h_data[i] = fx_value_i[0][15:0];
      for (int f = 0; f < NumFieldExtracts; f++) begin
        if (fx_en_i[f] && (fx_dst_i[f].cls == CntH) && (fx_dst_i[f].idx == 6'(i))) begin
          write_d.h_en[i]   = 1'b1;
          write_d.h_data[i] = fx_value_i[f][15:0];
        end
      end
    end
    for (int i = 0; i < NumB; i++) begin
      write_d.b_en[i]   = 1'b0;
      write_d.b_data[i] = fx_value_i[0][7:0];
      for (int f = 0; f < NumFieldExtracts; f++) begin
        if (fx_en_i[f] && (fx_dst_i[f].cls == CntB) && (fx_dst_i[f].idx == 6'(i))) begin
          write_d.b_en[i]   = 1'b1;
          write_d.b_data[i] = fx_value_i[f][7:0];
        end
      end
    end
  end

  always_comb begin
    update_d.valid       = apply_i.valid;
    update_d.ctx         = apply_i.ctx;
    update_d.apply       = apply_i.apply;
    update_d.last        = apply_i.last;
    update_d.perr        = apply_i.perr;
    update_d.policy      = apply_i.policy;
    update_d.payload_off = apply_i.payload_off;
    update_d.hdr_mask    = apply_i.hdr_mask;
    update_d.csum_role   = apply_i.csum_role;
    update_d.csum_off    = apply_i.csum_off;
    update_d.csum_raw    = apply_i.csum_raw;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
      write_q  <= '0;
    end else begin
      update_q <= update_d;
      write_q  <= write_d;
    end
  end

  assign update_o = update_q;
  assign write_o  = write_q;

  `LGS_ASSERT_KNOWN(UpdateValidKnown_A, update_q.valid, clk_i, !rst_ni)
  `LGS_ASSERT_INIT(RunFits_A, RunMaxBytes <= ImageBytes)

endmodule
