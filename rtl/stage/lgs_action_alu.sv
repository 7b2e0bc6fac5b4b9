`include "lgs_assert.svh"

module lgs_action_alu
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
  import lgs_action_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  lgs_alu_slot_t [     NumOps-1:0] ops_i,
    input  lgs_phv_t                        phv_i,
    input  logic          [ActionDataW-1:0] action_data_i,
    input  logic          [           31:0] hash0_i,
    input  logic          [           31:0] hash1_i,
    output lgs_phv_t                        phv_o
);

  // The slots are laid out in groups that take the PHV in once, because a leaf
  // of a single slot is bound by the pins of its PHV input.
  localparam int unsigned GroupSlots = 4;
  localparam int unsigned Groups = NumOps / GroupSlots;

  logic        [NumOps-1:0]       slot_write;
  lgs_cnt_id_t [NumOps-1:0]       slot_dst;
  logic        [NumOps-1:0][31:0] slot_value;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    lgs_action_group #(
        .SLOTS(GroupSlots)
    ) u_group (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (valid_i),
        .ops_i        (ops_i[g*GroupSlots+:GroupSlots]),
        .phv_i        (phv_i),
        .action_data_i(action_data_i),
        .hash0_i      (hash0_i),
        .hash1_i      (hash1_i),
        .write_o      (slot_write[g*GroupSlots+:GroupSlots]),
        .dst_o        (slot_dst[g*GroupSlots+:GroupSlots]),
        .value_o      (slot_value[g*GroupSlots+:GroupSlots])
    );
  end

  // a slot is dropped when a higher slot names the same container, so every
  // container is named by at most one surviving slot
  logic        [NumOps-1:0]       overridden;
  logic        [NumOps-1:0]       write_q;
  lgs_cnt_id_t [NumOps-1:0]       dst_q;
  logic        [NumOps-1:0][31:0] value_q;

  always_comb begin
    overridden = '0;
    for (int unsigned k = 0; k < NumOps; k++) begin
      for (int unsigned m = k + 1; m < NumOps; m++) begin
        if (slot_write[m] && slot_dst[m] == slot_dst[k]) begin
          overridden[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= slot_write & ~overridden;
    end
  end

  always_ff @(posedge clk_i) begin
    dst_q   <= slot_dst;
    value_q <= slot_value;
  end

  // input phv held for the containers no slot names
  localparam int unsigned BaseDelay = AluLatency - 1;

  lgs_phv_t [BaseDelay-1:0] base_q;

  always_ff @(posedge clk_i) begin
    base_q[0] <= phv_i;
    for (int unsigned d = 1; d < BaseDelay; d++) begin
      base_q[d] <= base_q[d-1];
    end
  end

  // write-back slices
  localparam int unsigned CountB = SliceBits / 8;
  localparam int unsigned CountH = SliceBits / 16;
  localparam int unsigned CountW = SliceBits / 32;

  lgs_phv_t base;

  assign base = base_q[BaseDelay-1];

  for (genvar s = 0; s < SlicesB; s++) begin : g_slice_b
    lgs_action_merge #(
        .WIDTH(8),
        .COUNT(CountB)
    ) u_merge (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .first_i({CntB, 6'(s * CountB)}),
        .write_i(write_q),
        .dst_i  (dst_q),
        .value_i(value_q),
        .cnt_i  (base.b[s*CountB+:CountB]),
        .cnt_o  (phv_o.b[s*CountB+:CountB])
    );
  end

  for (genvar s = 0; s < SlicesH; s++) begin : g_slice_h
    lgs_action_merge #(
        .WIDTH(16),
        .COUNT(CountH)
    ) u_merge (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .first_i({CntH, 6'(s * CountH)}),
        .write_i(write_q),
        .dst_i  (dst_q),
        .value_i(value_q),
        .cnt_i  (base.h[s*CountH+:CountH]),
        .cnt_o  (phv_o.h[s*CountH+:CountH])
    );
  end

  for (genvar s = 0; s < SlicesW; s++) begin : g_slice_w
    lgs_action_merge #(
        .WIDTH(32),
        .COUNT(CountW)
    ) u_merge (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .first_i({CntW, 6'(s * CountW)}),
        .write_i(write_q),
        .dst_i  (dst_q),
        .value_i(value_q),
        .cnt_i  (base.w[s*CountW+:CountW]),
        .cnt_o  (phv_o.w[s*CountW+:CountW])
    );
  end

  `LGS_ASSERT_INIT(GroupsCover_A, Groups * GroupSlots == NumOps)
  `LGS_ASSERT_INIT(SlicesCover_A,
                   SlicesB * CountB == NumB && SlicesH * CountH == NumH && SlicesW * CountW == NumW)
  `LGS_ASSERT_KNOWN(WriteKnown_A, write_q, clk_i, !rst_ni)

endmodule
