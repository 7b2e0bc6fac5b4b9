`include "lgs_assert.svh"

module lgs_xbar_slice
  import lgs_pkg::*;
  import lgs_stage_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    wr_i,
    input  logic [XbarEntryBytes-1:0][PhvByteW-1:0] wr_select_i,
    input  logic                                    load_i,
    input  logic                                    load_bank_i,
    input  logic                                    epoch_i,
    input  logic [      PhvBytes-1:0][         7:0] phv_bytes_i,
    output logic [XbarEntryBytes-1:0][         7:0] key_o
);

  typedef lgs_phv_byte_t [XbarEntryBytes-1:0] select_t;

  // shadow and two banks
  select_t       select_shadow_q;
  select_t [1:0] select_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_shadow_q <= '0;
      select_bank_q   <= '0;
    end else begin
      if (wr_i) begin
        select_shadow_q <= wr_select_i;
      end
      if (load_i) begin
        select_bank_q[load_bank_i] <= select_shadow_q;
      end
    end
  end

  // byte select
  // the select of a key byte is decoded once for all eight bits. Numbers from
  // 448 up match no byte and give zero.
  select_t select;
  logic [XbarEntryBytes-1:0][7:0] key_d;

  assign select = select_bank_q[epoch_i];

  logic [XbarEntryBytes-1:0][PhvBytes-1:0] hot;

  for (genvar i = 0; i < XbarEntryBytes; i++) begin : g_key
    for (genvar n = 0; n < PhvBytes; n++) begin : g_hot
      assign hot[i][n] = select[i] == PhvByteW'(n);
    end
  end

  lgs_onehot_mux #(
      .WIDTH  (8),
      .COUNT  (PhvBytes),
      .OUTPUTS(XbarEntryBytes)
  ) u_select (
      .select_i(hot),
      .data_i  (phv_bytes_i),
      .data_o  (key_d)
  );

  always_ff @(posedge clk_i) begin
    key_o <= key_d;
  end

  `LGS_ASSERT_INIT(SelectWidth_A, (1 << PhvByteW) >= PhvBytes)
  `LGS_ASSERT_KNOWN(EpochKnown_A, epoch_i, clk_i, !rst_ni)

endmodule
