bind lgs_ctrl_stats lgs_ctrl_stats_sva #(
    .NUM_STAGES(NUM_STAGES)
) u_stats_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ecc_sum_i (ecc_sum_i),
    .wr_addr_i (wr_addr_i),
    .clear_i   (clear_i),
    .rd_valid_i(rd_valid_i),
    .rd_addr_i (rd_addr_i),
    .rd_data_i (rd_data_o)
);

bind lgs_ctrl_cmd lgs_ctrl_cmd_sva u_cmd_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cmd_pop_i  (cmd_pop_o),
    .cmd_desc_i (cmd_desc_i),
    .rsp_full_i (rsp_full_i),
    .rsp_push_i (rsp_push_o),
    .rsp_entry_i(rsp_entry_o)
);

bind lgs_ctrl_scrub lgs_ctrl_scrub_sva u_scrub_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .interval_i      (interval_i),
    .restart_i       (restart_i),
    .index_i         (index_o),
    .cmd_valid_i     (cmd_valid_i),
    .cmd_req_i       (cmd_req_i),
    .cmd_ready_i     (cmd_ready_o),
    .ctrl_req_valid_i(ctrl_req_valid_o),
    .ctrl_req_i      (ctrl_req_o),
    .ctrl_req_ready_i(ctrl_req_ready_i)
);
