bind lgs_parse_arbiter lgs_parse_arbiter_sva u_arbiter_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .out_valid_i (out_valid_i),
    .out_port_i  (out_port_i),
    .ctrl_valid_i(ctrl_valid_i),
    .rdata_i     (rdata_i),
    .slot_i      (slot_o)
);

bind lgs_parse_dispatch lgs_parse_credit_sva #(
    .CREDITS(Credits)
) u_credit_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .admit_valid_i  (admit_valid_o),
    .admit_port_i   (admit_o.port),
    .credit_return_i(credit_return_i),
    .credit_i       (credit_q)
);

bind lgs_parse_order lgs_parse_order_sva #(
    .DEPTH(DEPTH)
) u_order_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .offer_i         (offer_i),
    .taken_i         (taken_o),
    .op_i            (op_o),
    .head_seq_i      (head_seq_o),
    .release_valid_i (release_valid_o),
    .release_port_i  (release_port_o),
    .ctrl_req_valid_i(ctrl_req_valid_i),
    .ctrl_req_ready_i(ctrl_req_ready_o),
    .out_valid_i     (out_valid_o),
    .out_port_i      (out_port_o),
    .ctrl_valid_i    (ctrl_valid_o),
    .track_port_i    ('0),
    .track_addr_i    ('0)
);
