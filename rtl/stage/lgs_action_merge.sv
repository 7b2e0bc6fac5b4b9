`include "lgs_assert.svh"

module lgs_action_merge
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
#(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned COUNT   = 16,
    localparam int unsigned OffsetW = $clog2(COUNT)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  lgs_cnt_id_t                         first_i,
    input  logic        [NumOps-1:0]            write_i,
    input  lgs_cnt_id_t [NumOps-1:0]            dst_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [NumOps-1:0][     31:0] value_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ COUNT-1:0][WIDTH-1:0] cnt_i,
    output logic        [ COUNT-1:0][WIDTH-1:0] cnt_o
);

  localparam lgs_cnt_id_t OffsetMask = lgs_cnt_id_t'(COUNT - 1);

  // one-hot select by container, the input value when no slot names it
  logic [NumOps-1:0]             in_slice;
  logic [NumOps-1:0][ COUNT-1:0] slot_hit;
  logic [ COUNT-1:0][NumOps-1:0] hit;

  for (genvar k = 0; k < NumOps; k++) begin : g_slot
    assign in_slice[k] = write_i[k] && ((dst_i[k] ^ first_i) & ~OffsetMask) == '0;
    assign slot_hit[k] = in_slice[k] ? COUNT'(1) << dst_i[k][OffsetW-1:0] : '0;

    for (genvar j = 0; j < COUNT; j++) begin : g_transpose
      assign hit[j][k] = slot_hit[k][j];
    end
  end

  // slot values are whole 32-bit containers, so a narrow slice keeps their low bits
  logic [NumOps-1:0][WIDTH-1:0] candidate;

  for (genvar k = 0; k < NumOps; k++) begin : g_candidate
    assign candidate[k] = value_i[k][WIDTH-1:0];
  end

  for (genvar j = 0; j < COUNT; j++) begin : g_cnt
    logic [ NumOps:0] select;
    logic [WIDTH-1:0] value;

    assign select = {hit[j] == '0, hit[j]};

    lgs_onehot_mux #(
        .WIDTH(WIDTH),
        .COUNT(NumOps + 1)
    ) u_select (
        .select_i(select),
        .data_i  ({cnt_i[j], candidate}),
        .data_o  (value)
    );

    always_ff @(posedge clk_i) begin
      cnt_o[j] <= value;
    end

    `LGS_ASSERT(OneSlot_A, $onehot0(hit[j]), clk_i, !rst_ni)
  end

  `LGS_ASSERT_INIT(SliceSize_A, COUNT >= 2 && (COUNT & (COUNT - 1)) == 0 && COUNT <= NumB)

endmodule
