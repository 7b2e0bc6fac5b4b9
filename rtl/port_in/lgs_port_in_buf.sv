`include "lgs_assert.svh"

module lgs_port_in_buf
  import lgs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                wr_valid_i,
    input logic [BufAddrW-1:0] wr_addr_i,
    input logic [BufWordW-1:0] wr_data_i,

    input  logic                fetch_req_i,
    input  logic [BufAddrW-1:0] fetch_addr_i,
    output logic                fetch_gnt_o,
    output logic                fetch_rvalid_o,
    output logic [BufWordW-1:0] fetch_rdata_o,

    input  logic                pay_req_i,
    input  logic [BufAddrW-1:0] pay_addr_i,
    output logic                pay_gnt_o,
    output logic                pay_rvalid_o,
    output logic [BufWordW-1:0] pay_rdata_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankAddrW = BufAddrW - 1;

  logic [NumBanks-1:0]                bank_write;
  logic [NumBanks-1:0]                fetch_wants;
  logic [NumBanks-1:0]                pay_wants;
  logic [NumBanks-1:0]                fetch_wins;
  logic [NumBanks-1:0]                pay_wins;
  logic [NumBanks-1:0]                pay_first_q;
  logic [NumBanks-1:0]                pay_first_d;
  logic [NumBanks-1:0]                bank_req;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_addr;
  logic [NumBanks-1:0][ BufWordW-1:0] bank_rdata;

  logic                               fetch_read_q;
  logic                               fetch_bank_q;
  logic                               fetch_rvalid_q;
  logic [BufWordW-1:0]                fetch_rdata_q;
  logic                               pay_read_q;
  logic                               pay_bank_q;
  logic                               pay_rvalid_q;
  logic [BufWordW-1:0]                pay_rdata_q;

  // bank arbitration: the write wins, two readers alternate on a conflict
  always_comb begin
    pay_first_d = pay_first_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_write[b]  = wr_valid_i && (wr_addr_i[0] == b[0]);
      fetch_wants[b] = fetch_req_i && (fetch_addr_i[0] == b[0]) && !bank_write[b];
      pay_wants[b]   = pay_req_i && (pay_addr_i[0] == b[0]) && !bank_write[b];
      fetch_wins[b]  = fetch_wants[b] && !(pay_wants[b] && pay_first_q[b]);
      pay_wins[b]    = pay_wants[b] && !fetch_wins[b];
      if (fetch_wants[b] && pay_wants[b]) begin
        pay_first_d[b] = !pay_first_q[b];
      end
    end
  end

  assign fetch_gnt_o = |fetch_wins;
  assign pay_gnt_o   = |pay_wins;

  // banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_comb begin
      bank_req[b]  = bank_write[b] || fetch_wins[b] || pay_wins[b];
      bank_addr[b] = wr_addr_i[BufAddrW-1:1];
      if (fetch_wins[b]) begin
        bank_addr[b] = fetch_addr_i[BufAddrW-1:1];
      end else if (pay_wins[b]) begin
        bank_addr[b] = pay_addr_i[BufAddrW-1:1];
      end
    end

    lgs_ram_sp #(
        .WIDTH(BufWordW),
        .DEPTH(BufBankWords)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(wr_data_i),
        .rdata_o(bank_rdata[b])
    );
  end

  // read return, two cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_first_q    <= '0;
      fetch_read_q   <= 1'b0;
      fetch_rvalid_q <= 1'b0;
      pay_read_q     <= 1'b0;
      pay_rvalid_q   <= 1'b0;
    end else begin
      pay_first_q    <= pay_first_d;
      fetch_read_q   <= fetch_gnt_o;
      fetch_rvalid_q <= fetch_read_q;
      pay_read_q     <= pay_gnt_o;
      pay_rvalid_q   <= pay_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_bank_q <= fetch_addr_i[0];
    pay_bank_q   <= pay_addr_i[0];
    if (fetch_read_q) begin
      fetch_rdata_q <= bank_rdata[fetch_bank_q];
    end
    if (pay_read_q) begin
      pay_rdata_q <= bank_rdata[pay_bank_q];
    end
  end

  assign fetch_rvalid_o = fetch_rvalid_q;
  assign fetch_rdata_o  = fetch_rdata_q;
  assign pay_rvalid_o   = pay_rvalid_q;
  assign pay_rdata_o    = pay_rdata_q;

  `LGS_ASSERT(FetchGntReq_A, fetch_gnt_o |-> fetch_req_i, clk_i, !rst_ni)
  `LGS_ASSERT(PayGntReq_A, pay_gnt_o |-> pay_req_i, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(FetchGntWritten_A,
                    fetch_gnt_o && wr_valid_i && (fetch_addr_i[0] == wr_addr_i[0]), clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(PayGntWritten_A, pay_gnt_o && wr_valid_i && (pay_addr_i[0] == wr_addr_i[0]),
                    clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(SameBankGnt_A, fetch_gnt_o && pay_gnt_o && (fetch_addr_i[0] == pay_addr_i[0]),
                    clk_i, !rst_ni)
  `LGS_ASSERT(FetchRvalid_A, fetch_gnt_o |-> ##2 fetch_rvalid_o, clk_i, !rst_ni)
  `LGS_ASSERT(PayRvalid_A, pay_gnt_o |-> ##2 pay_rvalid_o, clk_i, !rst_ni)

endmodule
