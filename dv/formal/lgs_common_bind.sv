bind lgs_fifo lgs_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .wdata_i(wdata_i),
    .full_i (full_o),
    .pop_i  (pop_i),
    .rdata_i(rdata_o),
    .empty_i(empty_o),
    .count_i(count_o),
    .track_i(1'b1)
);

bind lgs_rr_arb lgs_rr_arb_sva #(
    .N(N)
) u_rr_arb_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .gnt_i    (gnt_o)
);

bind lgs_common_tb lgs_secded_sva #(
    .DATA_W(169)
) u_secded_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .data_i     (ecc_data_i),
    .flip_i     (ecc_flip_i),
    .corrected_i(ecc_data_o),
    .sbe_i      (ecc_sbe_o),
    .dbe_i      (ecc_dbe_o)
);
