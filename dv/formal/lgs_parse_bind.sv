bind lgs_parse_arbiter lgs_parse_arbiter_sva u_arbiter_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .done_i          (done_i),
    .port_i          (port_i),
    .seq_i           (seq_i),
    .free_i          (free_o),
    .release_valid_i (release_valid_o),
    .release_port_i  (release_port_o),
    .ctrl_req_valid_i(ctrl_req_valid_i)
);
