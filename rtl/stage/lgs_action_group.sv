`include "lgs_assert.svh"

module lgs_action_group
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
  import lgs_action_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  lgs_alu_slot_t [      SLOTS-1:0]       ops_i,
    input  lgs_phv_t                              phv_i,
    input  logic          [ActionDataW-1:0]       action_data_i,
    input  logic          [           31:0]       hash0_i,
    input  logic          [           31:0]       hash1_i,
    output logic          [      SLOTS-1:0]       write_o,
    output lgs_cnt_id_t   [      SLOTS-1:0]       dst_o,
    output logic          [      SLOTS-1:0][31:0] value_o
);

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    lgs_action_slot u_slot (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (valid_i),
        .op_i         (ops_i[k]),
        .phv_i        (phv_i),
        .action_data_i(action_data_i),
        .hash0_i      (hash0_i),
        .hash1_i      (hash1_i),
        .write_o      (write_o[k]),
        .dst_o        (dst_o[k]),
        .value_o      (value_o[k])
    );
  end

  `LGS_ASSERT_INIT(SlotsPositive_A, SLOTS > 0)
  `LGS_ASSERT_KNOWN(WriteKnown_A, write_o, clk_i, !rst_ni)

endmodule
