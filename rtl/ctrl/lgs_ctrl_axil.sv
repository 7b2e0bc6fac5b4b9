`include "lgs_assert.svh"

module lgs_ctrl_axil
  import lgs_pkg::*;
  import lgs_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    output logic                          wr_valid_o,
    output logic          [AxilAddrW-1:0] wr_addr_o,
    output logic          [AxilDataW-1:0] wr_data_o,
    input  lgs_axi_resp_e                 wr_resp_i,

    output logic                          rd_valid_o,
    output logic          [AxilAddrW-1:0] rd_addr_o,
    input  logic                          rd_valid_i,
    input  logic          [AxilDataW-1:0] rd_data_i,
    input  lgs_axi_resp_e                 rd_resp_i
);

  logic                          aw_valid_q;
  logic          [AxilAddrW-1:0] aw_addr_q;
  logic                          w_valid_q;
  logic          [AxilDataW-1:0] w_data_q;
  logic                          b_valid_q;
  lgs_axi_resp_e                 b_resp_q;
  logic                          ar_valid_q;
  logic          [AxilAddrW-1:0] ar_addr_q;
  logic                          rd_busy_q;
  logic                          r_valid_q;
  logic          [AxilDataW-1:0] r_data_q;
  lgs_axi_resp_e                 r_resp_q;

  logic                          aw_take;
  logic                          w_take;
  logic                          ar_take;

  assign s_axil_awready_o = ready_i && !aw_valid_q;
  assign s_axil_wready_o = ready_i && !w_valid_q;
  assign s_axil_arready_o = ready_i && !ar_valid_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  // write
  assign wr_valid_o = aw_valid_q && w_valid_q && !b_valid_q;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= RespOkay;
    end else begin
      if (aw_take) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr_i;
      end else if (wr_valid_o) begin
        aw_valid_q <= 1'b0;
      end

      if (w_take) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata_i;
      end else if (wr_valid_o) begin
        w_valid_q <= 1'b0;
      end

      if (wr_valid_o) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_resp_i;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // read
  assign rd_valid_o = ar_valid_q && !rd_busy_q && !r_valid_q;
  assign rd_addr_o = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      rd_busy_q  <= 1'b0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      r_resp_q   <= RespOkay;
    end else begin
      if (ar_take) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr_i;
      end else if (rd_valid_o) begin
        ar_valid_q <= 1'b0;
      end

      if (rd_valid_o) begin
        rd_busy_q <= 1'b1;
      end else if (rd_valid_i) begin
        rd_busy_q <= 1'b0;
      end

      if (rd_valid_i) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data_i;
        r_resp_q  <= rd_resp_i;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

  // master obligations
  `LGS_ASSERT(AwHeld_A, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i, clk_i, !rst_ni)
  `LGS_ASSERT(AwStable_A, s_axil_awvalid_i && !s_axil_awready_o |=> $stable(s_axil_awaddr_i),
              clk_i, !rst_ni)
  `LGS_ASSERT(WHeld_A, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i, clk_i, !rst_ni)
  `LGS_ASSERT(WStable_A, s_axil_wvalid_i && !s_axil_wready_o |=> $stable(s_axil_wdata_i), clk_i,
              !rst_ni)
  `LGS_ASSERT(ArHeld_A, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i, clk_i, !rst_ni)
  `LGS_ASSERT(ArStable_A, s_axil_arvalid_i && !s_axil_arready_o |=> $stable(s_axil_araddr_i),
              clk_i, !rst_ni)

  // slave obligations
  `LGS_ASSERT(BHeld_A, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                       (s_axil_bresp_o), clk_i, !rst_ni)
  `LGS_ASSERT(RHeld_A, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                       (s_axil_rdata_o) && $stable(s_axil_rresp_o), clk_i, !rst_ni)
  `LGS_ASSERT(NoReadyBeforeInit_A,
              !ready_i |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o, clk_i,
              !rst_ni)
  `LGS_ASSERT(ReadReturns_A, rd_valid_o |=> rd_valid_i, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(StrayReadData_A, rd_valid_i && !rd_busy_q, clk_i, !rst_ni)

endmodule
