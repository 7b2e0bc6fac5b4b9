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
