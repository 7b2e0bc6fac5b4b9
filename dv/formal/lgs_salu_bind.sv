bind lgs_salu lgs_salu_sva #(
    .DEPTH(DEPTH)
) u_salu_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_index_i (req_index_i),
    .req_opnd_i  (req_opnd_i),
    .req_prog_i  (s0_op.prog),
    .ctl_valid_i (ctl_valid_i),
    .ctl_op_i    (ctl_op_i),
    .ctl_index_i (ctl_index_i),
    .ctl_wdata_i (ctl_wdata_i),
    .out_valid_i (out_valid_o),
    .out_value_i (out_value_o),
    .ctl_rvalid_i(ctl_rvalid_o),
    .ctl_rdata_i (ctl_rdata_o),
    .ctl_status_i(ctl_status_o),
    .ecc_evt_i   (ecc_evt_o)
);
