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

bind lgs_parse_finish lgs_parse_finish_sva u_finish_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .done_i      (done_i),
    .port_i      (port_i),
    .seq_i       (seq_i),
    .ctx_result_i(result_i),
    .taken_i     (taken_i),
    .offer_i     (offer_o),
    .result_i    (result_o),
    .free_i      (free_o),
    .track_i     ('1)
);

bind lgs_parse_dispatch lgs_parse_dispatch_sva u_dispatch_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .epoch_i        (epoch_i),
    .share_i        (share_i),
    .ctx_active_i   (ctx_active_i),
    .ctx_port_i     (ctx_port_i),
    .release_valid_i(release_valid_i),
    .release_port_i (release_port_i),
    .admit_valid_i  (admit_valid_o),
    .admit_engine_i (admit_engine_o),
    .admit_local_i  (admit_local_o),
    .admit_i        (admit_o),
    .admit_bank_i   (admit_bank_o)
);
