`include "lgs_assert.svh"

module lgs_deparse_gap
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  valid_i,
    input logic [     PortW-1:0] lane_i,
    input logic [ImageBytes-1:0] emit_i,

    output logic                       valid_o,
    output logic [     PortW-1:0]      lane_o,
    output logic [ImageBytes-1:0]      emit_o,
    output logic [ImageBytes-1:0][7:0] shift_o
);

  localparam int unsigned Groups = ImageBytes / GroupBytes;
  localparam int unsigned First = 2;

  // frames and emitted bytes along the image pipeline
  logic [CsumDoneStage:First]                 valid_q;
  logic [CsumDoneStage:First][     PortW-1:0] lane_q;
  logic [CsumDoneStage:First][ImageBytes-1:0] emit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= ($bits(valid_q))'({valid_q, valid_i});
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q <= ($bits(lane_q))'({lane_q, lane_i});
    emit_q <= ($bits(emit_q))'({emit_q, emit_i});
  end

  // shift of each byte, in the last three image stages
  logic [    Groups-1:0][ GroupBytes-1:0][            3:0] inner_d;
  logic [    Groups-1:0][ GroupBytes-1:0][            3:0] inner_q;
  logic [    Groups-2:0][GroupCountW-1:0]                  gaps_d;
  logic [    Groups-2:0][GroupCountW-1:0]                  gaps_q;
  logic [    Groups-1:0][            7:0]                  base_d;
  logic [    Groups-1:0][            7:0]                  base_q;
  logic [    Groups-1:0][ GroupBytes-1:0][            3:0] inner_late_q;
  logic [ImageBytes-1:0][            7:0]                  shift_d;
  logic [ImageBytes-1:0][            7:0]                  shift_q;

  logic [    Groups-1:0][ GroupBytes-1:0][GroupCountW-1:0] gap_scan;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      gap_scan[g]   = group_scan(~emit_q[ShiftStage][GroupBytes*g+:GroupBytes]);
      inner_d[g][0] = '0;
      for (int unsigned i = 1; i < GroupBytes; i++) begin
        inner_d[g][i] = gap_scan[g][i-1][3:0];
      end
    end
    for (int unsigned g = 0; g < Groups - 1; g++) begin
      gaps_d[g] = gap_scan[g][GroupBytes-1];
    end
  end

  // group prefix as a log-depth scan
  localparam int unsigned ScanLevels = $clog2(Groups);

  logic [ScanLevels:0][Groups-1:0][7:0] scan;

  for (genvar g = 0; g < Groups; g++) begin : g_scan_in
    if (g == 0) begin : g_first
      assign scan[0][g] = '0;
    end else begin : g_rest
      assign scan[0][g] = 8'(gaps_q[g-1]);
    end
  end

  for (genvar level = 0; level < ScanLevels; level++) begin : g_scan
    for (genvar g = 0; g < Groups; g++) begin : g_group
      if (g >= (1 << level)) begin : g_add
        assign scan[level+1][g] = scan[level][g] + scan[level][g-(1<<level)];
      end else begin : g_pass
        assign scan[level+1][g] = scan[level][g];
      end
    end
  end

  assign base_d = scan[ScanLevels];

  always_comb begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      shift_d[k] = base_q[k/GroupBytes] + 8'(inner_late_q[k/GroupBytes][k%GroupBytes]);
    end
  end

  always_ff @(posedge clk_i) begin
    inner_q <= inner_d;
    gaps_q <= gaps_d;
    base_q <= base_d;
    inner_late_q <= inner_q;
    shift_q <= shift_d;
  end

  assign valid_o = valid_q[CsumDoneStage];
  assign lane_o  = lane_q[CsumDoneStage];
  assign emit_o  = emit_q[CsumDoneStage];
  assign shift_o = shift_q;

  `LGS_ASSERT_INIT(ShiftInside_A, ShiftStage >= First)

endmodule
