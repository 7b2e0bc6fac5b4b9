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
