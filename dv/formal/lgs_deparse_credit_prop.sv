module lgs_deparse_credit_prop
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
#(
    parameter  int unsigned HDR_ROWS = 4,
    localparam int unsigned CountW   = $clog2(HDR_ROWS) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           entry_valid_i,
    input lgs_lane_entry_t                entry_i,
    input logic                           row_valid_i,
    input logic            [ HdrRowW-1:0] row_i,
    input logic            [BufBanks-1:0] pay_allow_i,
    input logic                           pay_rvalid_i,
    input logic            [BufWordW-1:0] pay_rdata_i,
    input logic                           tx_tready_i
);

  logic                             pay_req;
  logic             [ BufAddrW-1:0] pay_addr;
  logic                             free_valid;
  logic             [   BufAddrW:0] free_blocks;
  logic                             credit_return;
  logic             [AxisDataW-1:0] tx_tdata;
  logic             [AxisKeepW-1:0] tx_tkeep;
  logic                             tx_tlast;
  lgs_tx_user_t                     tx_tuser;
  logic                             tx_tvalid;
  lgs_tx_drop_evt_t                 drop_evt;

  lgs_deparse_lane #(
      .LANE    (0),
      .HDR_ROWS(HDR_ROWS)
  ) u_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_valid_i  (entry_valid_i),
      .entry_i        (entry_i),
      .row_valid_i    (row_valid_i),
      .row_i          (row_i),
      .pay_req_o      (pay_req),
      .pay_addr_o     (pay_addr),
      .pay_allow_i    (pay_allow_i),
      .pay_rvalid_i   (pay_rvalid_i),
      .pay_rdata_i    (pay_rdata_i),
      .free_valid_o   (free_valid),
      .free_blocks_o  (free_blocks),
      .credit_return_o(credit_return),
      .tx_tdata_o     (tx_tdata),
      .tx_tkeep_o     (tx_tkeep),
      .tx_tlast_o     (tx_tlast),
      .tx_tuser_o     (tx_tuser),
      .tx_tvalid_o    (tx_tvalid),
      .tx_tready_i    (tx_tready_i),
      .drop_evt_o     (drop_evt)
  );

  lgs_deparse_credit_sva #(
      .HDR_ROWS(HDR_ROWS)
  ) u_sva (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_valid_i  (entry_valid_i),
      .credit_return_i(credit_return),
      .frames_i       (u_lane.frames_q)
  );

  lgs_formal_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // header rows written and not yet matched by an entry
  logic [CountW:0] rows_ahead_q;
  logic            row_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_ahead_q <= '0;
      row_prev_q   <= 1'b0;
    end else begin
      rows_ahead_q <= rows_ahead_q + (CountW + 1)'(entry_valid_i) - (CountW + 1)'(row_valid_i);
      row_prev_q   <= row_valid_i;
    end
  end

  // the deparser sends an entry only while its lane has a credit left, as
  // the dispatcher proof shows, and writes the entry's header row after it,
  // never in two consecutive cycles. rows and entries carry any content.
  always_comb begin
    if (rst_ni) begin
      assume (!entry_valid_i || u_sva.owed_q < (CountW + 1)'(HDR_ROWS));
      assume (!row_valid_i || rows_ahead_q != '0);
      assume (!row_valid_i || !row_prev_q);
    end
  end

endmodule
