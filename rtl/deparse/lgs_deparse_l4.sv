`include "lgs_assert.svh"

module lgs_deparse_l4
  import lgs_pkg::*;
  import lgs_deparse_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  lgs_csum_level_t                       level_i,
    input  logic            [ImageBytes-1:0][7:0] image_i,
    output lgs_region_req_t                       region_o,
    output lgs_l4_part_t                          part_o
);

  localparam int unsigned Ipv4AddrOff = 12;
  localparam int unsigned Ipv4AddrLen = 8;
  localparam int unsigned Ipv6AddrOff = 8;
  localparam int unsigned Ipv6AddrLen = 32;
  localparam int unsigned TcpCsumOff = 16;
  localparam int unsigned UdpCsumOff = 6;
  localparam int unsigned Depth = CsumRegionLatency + 1;

  // address span and checksum field, a cycle ahead of the image
  logic [CsumPosW-1:0] addr_start;
  logic [CsumPosW-1:0] addr_stop;
  logic [CsumPosW-1:0] field_pos;

  always_comb begin
    addr_start = CsumPosW'(level_i.ip_off) + CsumPosW'(Ipv6AddrOff);
    addr_stop  = addr_start;
    if (level_i.ip_kind == IpV4) begin
      addr_start = CsumPosW'(level_i.ip_off) + CsumPosW'(Ipv4AddrOff);
      addr_stop  = CsumPosW'(level_i.ip_off) + CsumPosW'(Ipv4AddrOff + Ipv4AddrLen);
    end else if (level_i.ip_kind == IpV6) begin
      addr_stop = CsumPosW'(level_i.ip_off) + CsumPosW'(Ipv6AddrOff + Ipv6AddrLen);
    end
    field_pos = CsumPosW'(level_i.l4_off)
                + CsumPosW'((level_i.l4_kind == L4Tcp) ? TcpCsumOff : UdpCsumOff);
  end

  logic         [ImageBytes-1:0] addr_mask_q;
  logic         [           7:0] addr_start_q;
  logic         [  CsumPosW-1:0] field_pos_q;
  logic         [           7:0] l4_off_q;
  lgs_l4_kind_e                  l4_kind_q;
  logic         [          15:0] l4_sum_start_q;
  logic                          valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < ImageBytes; k++) begin
      addr_mask_q[k] <= (CsumPosW'(k) >= addr_start) && (CsumPosW'(k) < addr_stop);
    end
    addr_start_q <= addr_start[7:0];
    field_pos_q <= field_pos;
    l4_off_q <= level_i.l4_off;
    l4_kind_q <= level_i.l4_kind;
    l4_sum_start_q <= level_i.l4_sum;
  end

  // the region sum has a leaf of its own, which reads the same image
  assign region_o.valid   = valid_q;
  assign region_o.start   = l4_off_q;
  assign region_o.skip_en = field_pos_q < CsumPosW'(ImageBytes);
  assign region_o.skip    = field_pos_q[7:0];

  // address sum over the image as it now stands, sent or not
  logic        addr_valid;
  logic [15:0] addr_sum;

  lgs_csum_region #(
      .WINDOW_WORDS(CsumWindowWords)
  ) u_addr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q),
      .image_i  (image_i),
      .count_i  (addr_mask_q),
      .addend_i ('0),
      .start_i  (addr_start_q),
      .skip_en_i(1'b0),
      .skip_i   ('0),
      .valid_o  (addr_valid),
      .sum_o    (addr_sum)
  );

  // incoming checksum and its pair with the recorded sum
  logic         [     15:0]               hc;
  logic         [     15:0]               hc_q;
  logic         [     15:0]               pair_d;
  logic         [Depth-1:1]               keep_zero_q;
  logic         [Depth-1:2][        15:0] pair_q;
  logic         [     15:0]               l4_sum_q;
  lgs_l4_kind_e [Depth-1:1]               kind_q;
  logic         [Depth-1:1][CsumPosW-1:0] pos_q;

  always_comb begin
    hc[15:8] = (field_pos_q < CsumPosW'(ImageBytes)) ? image_i[field_pos_q[7:0]] : 8'h00;
    hc[7:0] = (field_pos_q + 1'b1 < CsumPosW'(ImageBytes)) ? image_i[field_pos_q[7:0]+1'b1] : 8'h00;
    pair_d = ones_add(~hc_q, ~l4_sum_q);
  end

  always_ff @(posedge clk_i) begin
    hc_q           <= hc;
    keep_zero_q[1] <= (l4_kind_q == L4Udp) && (hc == '0);
    l4_sum_q       <= l4_sum_start_q;
    kind_q[1]      <= l4_kind_q;
    pos_q[1]       <= field_pos_q;
    pair_q[2]      <= pair_d;
    for (int unsigned i = 2; i < Depth; i++) begin
      keep_zero_q[i] <= keep_zero_q[i-1];
      kind_q[i]      <= kind_q[i-1];
      pos_q[i]       <= pos_q[i-1];
    end
    for (int unsigned i = 3; i < Depth; i++) begin
      pair_q[i] <= pair_q[i-1];
    end
  end

  // the step that takes the result combines it with the region sum
  assign part_o.valid     = addr_valid;
  assign part_o.pair      = pair_q[Depth-1];
  assign part_o.addr_sum  = addr_sum;
  assign part_o.kind      = kind_q[Depth-1];
  assign part_o.keep_zero = keep_zero_q[Depth-1];
  assign part_o.pos       = pos_q[Depth-1];

  `LGS_ASSERT_INIT(PairInTime_A, Depth >= 3)

endmodule
