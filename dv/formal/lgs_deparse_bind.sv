bind lgs_deparse_lane lgs_deparse_credit_sva #(
    .HDR_ROWS(HDR_ROWS)
) u_credit_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .entry_valid_i  (entry_valid_i),
    .credit_return_i(credit_return_o),
    .frames_i       (frames_q)
);
