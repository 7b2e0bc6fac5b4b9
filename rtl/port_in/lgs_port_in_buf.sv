`include "lgs_assert.svh"

module lgs_port_in_buf
  import lgs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                wr_next_i,
    input logic                wr_next_bank_i,
    input logic                wr_valid_i,
    input logic [BufAddrW-1:0] wr_addr_i,
    input logic [BufWordW-1:0] wr_data_i,

    input  logic                fetch_req_i,
    input  logic [BufAddrW-1:0] fetch_addr_i,
    output logic [BufBanks-1:0] fetch_allow_o,
    output logic                fetch_rvalid_o,
    output logic [BufWordW-1:0] fetch_rdata_o,

    input  logic                pay_req_i,
    input  logic [BufAddrW-1:0] pay_addr_i,
    output logic [BufBanks-1:0] pay_allow_o,
    output logic                pay_rvalid_o,
    output logic [BufWordW-1:0] pay_rdata_o
);

  localparam int unsigned BankAddrW = BufAddrW - 1;

  logic [BufBanks-1:0]                fetch_allow_q;
  logic [BufBanks-1:0]                pay_allow_q;
  logic [BufBanks-1:0]                pay_expect_q;
  logic [BufBanks-1:0]                fetch_allow_d;
  logic [BufBanks-1:0]                pay_allow_d;
  logic [BufBanks-1:0]                write_next;
  logic [BufBanks-1:0]                pay_next;
  logic                               pay_refused_q;
  logic                               pay_first_other;
  logic                               fetch_wait;
  logic                               steal;
  logic [BufBanks-1:0]                steal_bank;
  logic [BufBanks-1:0]                steal_q;

  logic                               fetch_take;
  logic                               pay_take;
  logic [BufBanks-1:0]                bank_write;
  logic [BufBanks-1:0]                fetch_read;
  logic [BufBanks-1:0]                pay_read;
  logic [BufBanks-1:0]                bank_req;
  logic [BufBanks-1:0][BankAddrW-1:0] bank_addr;
  logic [BufBanks-1:0][ BufWordW-1:0] bank_rdata;

  logic                               fetch_read_q;
  logic                               fetch_bank_q;
  logic                               fetch_rvalid_q;
  logic [BufWordW-1:0]                fetch_rdata_q;
  logic                               pay_read_q;
  logic                               pay_bank_q;
  logic                               pay_rvalid_q;
  logic [BufWordW-1:0]                pay_rdata_q;

  // reads taken this cycle
  assign fetch_take = fetch_req_i && fetch_allow_q[fetch_addr_i[0]];
  assign pay_take   = pay_req_i && pay_allow_q[pay_addr_i[0]];

  // The payload reader is expected to want the next word after a taken read
  // and the same word after a refused one, and is given that bank unless it is
  // written. The window fetch is given every other bank, so it never waits for
  // an idle payload reader. An expected payload read then waits only for a
  // write, which never hits one bank twice in a row.
  //
  // A waiting fetch takes the expected bank instead when the bank is written
  // now, so that it stays unwritten for the next two cycles, and the payload
  // reader has just had a read or a first refusal of a request that was not
  // expected. The payload reader then gets the bank one cycle later, within
  // its bound.
  assign fetch_wait = fetch_req_i && !fetch_take;
  assign pay_first_other = pay_req_i && !pay_take && !pay_refused_q && !pay_expect_q[pay_addr_i[0]];
  assign steal = fetch_wait && bank_write[fetch_addr_i[0]] && pay_next[fetch_addr_i[0]]
                 && (pay_take || pay_first_other);

  always_comb begin
    for (int unsigned b = 0; b < BufBanks; b++) begin
      write_next[b]    = wr_next_i && (wr_next_bank_i == b[0]);
      pay_next[b]      = pay_req_i && ((pay_addr_i[0] ^ pay_take) == b[0]);
      steal_bank[b]    = steal && (fetch_addr_i[0] == b[0]);
      pay_allow_d[b]   = pay_next[b] && !write_next[b] && !steal_bank[b];
      fetch_allow_d[b] = (!pay_next[b] || steal_bank[b]) && !write_next[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_allow_q <= '0;
      pay_allow_q   <= '0;
      pay_expect_q  <= '0;
      pay_refused_q <= 1'b0;
      steal_q       <= '0;
    end else begin
      fetch_allow_q <= fetch_allow_d;
      pay_allow_q   <= pay_allow_d;
      pay_expect_q  <= pay_next;
      pay_refused_q <= pay_req_i && !pay_take;
      steal_q       <= steal_bank;
    end
  end

  assign fetch_allow_o = fetch_allow_q;
  assign pay_allow_o   = pay_allow_q;

  // banks
  for (genvar b = 0; b < BufBanks; b++) begin : g_bank
    always_comb begin
      bank_write[b] = wr_valid_i && (wr_addr_i[0] == b[0]);
      fetch_read[b] = fetch_take && (fetch_addr_i[0] == b[0]);
      pay_read[b]   = pay_take && (pay_addr_i[0] == b[0]);
      bank_req[b]   = bank_write[b] || fetch_read[b] || pay_read[b];
      bank_addr[b]  = wr_addr_i[BufAddrW-1:1];
      if (fetch_read[b]) begin
        bank_addr[b] = fetch_addr_i[BufAddrW-1:1];
      end else if (pay_read[b]) begin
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

  // read return, two cycles after the read is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_read_q   <= 1'b0;
      fetch_rvalid_q <= 1'b0;
      pay_read_q     <= 1'b0;
      pay_rvalid_q   <= 1'b0;
    end else begin
      fetch_read_q   <= fetch_take;
      fetch_rvalid_q <= fetch_read_q;
      pay_read_q     <= pay_take;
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

  `LGS_ASSERT_INIT(TwoBanks_A, BufBanks == 2 && BufBankWords * BufBanks == BufWords)
  `LGS_ASSERT(WriteAnnounced_A, wr_valid_i == $past(wr_next_i), clk_i, !rst_ni)
  `LGS_ASSERT(WriteBankAnnounced_A, wr_valid_i |-> wr_addr_i[0] == $past(wr_next_bank_i), clk_i,
              !rst_ni)
  `LGS_ASSERT_NEVER(AllowShared_A, (fetch_allow_q & pay_allow_q) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(AllowWritten_A, ((fetch_allow_q | pay_allow_q) & bank_write) != '0, clk_i,
                    !rst_ni)
  `LGS_ASSERT_NEVER(
      BankOverbooked_A,
      (bank_write & fetch_read) != '0 || (bank_write & pay_read) != '0 || (fetch_read & pay_read) != '0,
      clk_i, !rst_ni)
  `LGS_ASSERT(PayWaitsOnWriteOrFetch_A,
              pay_req_i && pay_expect_q[pay_addr_i[0]] && !pay_take |->
              bank_write[pay_addr_i[0]] || steal_q[pay_addr_i[0]], clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WriteBackToBack_A, (bank_write & $past(bank_write)) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(WriteSpacing_A, (bank_write & $past(bank_write, 2)) != '0, clk_i, !rst_ni)
  `LGS_ASSERT_NEVER(StealWritten_A, (steal_bank & write_next) != '0, clk_i, !rst_ni)
  `LGS_ASSERT(FetchRvalid_A, fetch_take |-> ##2 fetch_rvalid_o, clk_i, !rst_ni)
  `LGS_ASSERT(PayRvalid_A, pay_take |-> ##2 pay_rvalid_o, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(FetchTakeKnown_A, fetch_take, clk_i, !rst_ni)
  `LGS_ASSERT_KNOWN(PayTakeKnown_A, pay_take, clk_i, !rst_ni)

endmodule
