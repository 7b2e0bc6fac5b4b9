bind lgs_exact lgs_exact_hitless_sva u_hitless_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lkp_valid_i    (lkp_valid_i),
    .lkp_key_i      (lkp_key_i),
    .res_valid_i    (res_valid_o),
    .res_hit_i      (res_hit_o),
    .res_action_i   (res_action_o),
    .res_data_i     (res_data_o),
    .tbl_req_valid_i(tbl_req_valid_i),
    .tbl_req_ready_i(tbl_req_ready_o),
    .tbl_req_i      (tbl_req_i),
    .tbl_rsp_i      (tbl_rsp_o),
    .ecc_evt_i      (ecc_evt_o),
    .pick_i         (1'b1)
);
