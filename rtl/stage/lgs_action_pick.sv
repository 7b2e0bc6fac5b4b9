`include "lgs_assert.svh"

module lgs_action_pick
  import lgs_pkg::*;
  import lgs_action_pkg::*;
(
    input  lgs_phv_t               phv_i,
    input  logic     [CntIdxW-1:0] idx_i,
    output logic     [        7:0] b_o,
    output logic     [       15:0] h_o,
    output logic     [       31:0] w_o
);

  lgs_cnt_sel_t select;

  assign select = lgs_cnt_sel_t'(1) << idx_i;

  lgs_onehot_mux #(
      .WIDTH(8),
      .COUNT(NumB)
  ) u_b (
      .select_i(select),
      .data_i  (phv_i.b),
      .data_o  (b_o)
  );

  lgs_onehot_mux #(
      .WIDTH(16),
      .COUNT(NumH)
  ) u_h (
      .select_i(select),
      .data_i  (phv_i.h),
      .data_o  (h_o)
  );

  lgs_onehot_mux #(
      .WIDTH(32),
      .COUNT(NumW)
  ) u_w (
      .select_i(select),
      .data_i  (phv_i.w),
      .data_o  (w_o)
  );

  `LGS_ASSERT_INIT(CountMatches_A, NumB == CntCount && NumH == CntCount && NumW == CntCount)

endmodule
