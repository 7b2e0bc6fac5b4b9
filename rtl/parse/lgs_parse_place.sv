`include "lgs_assert.svh"

module lgs_parse_place
  import lgs_pkg::*;
  import lgs_parse_pkg::*;
(
    input  logic             [     RunMaxBytes-1:0][ 7:0] run_data_i,
    input  logic             [         RunLenW-1:0]       run_bytes_i,
    input  logic             [            DstW-1:0]       dst_i,
    input  logic             [NumFieldExtracts-1:0]       fx_en_i,
    input  lgs_cnt_id_t      [NumFieldExtracts-1:0]       fx_dst_i,
    input  logic             [NumFieldExtracts-1:0][31:0] fx_value_i,
    output lgs_parse_write_t                              write_o
);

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
        write_o.img_en[4*w+b]   = en[b];
        write_o.img_data[4*w+b] = data[31-8*b-:8];
      end
    end
    for (int i = 0; i < NumH; i++) begin
      write_o.h_en[i]   = 1'b0;
      write_o.h_data[i] = fx_value_i[0][15:0];
      for (int f = 0; f < NumFieldExtracts; f++) begin
        if (fx_en_i[f] && (fx_dst_i[f].cls == CntH) && (fx_dst_i[f].idx == 6'(i))) begin
          write_o.h_en[i]   = 1'b1;
          write_o.h_data[i] = fx_value_i[f][15:0];
        end
      end
    end
    for (int i = 0; i < NumB; i++) begin
      write_o.b_en[i]   = 1'b0;
      write_o.b_data[i] = fx_value_i[0][7:0];
      for (int f = 0; f < NumFieldExtracts; f++) begin
        if (fx_en_i[f] && (fx_dst_i[f].cls == CntB) && (fx_dst_i[f].idx == 6'(i))) begin
          write_o.b_en[i]   = 1'b1;
          write_o.b_data[i] = fx_value_i[f][7:0];
        end
      end
    end
  end

  `LGS_ASSERT_INIT(RunFits_A, RunMaxBytes <= ImageBytes)

endmodule
