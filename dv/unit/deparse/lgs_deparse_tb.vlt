`verilator_config
// the testbench drives and samples the ports, and the latency cases watch the
// row write of the high packer
public_flat_rw -module "lgs_deparse_tb" -var "*"
public_flat_rw -module "lgs_deparse_pack_high" -var "row_valid_o"
public_flat_rw -module "lgs_deparse_pack_high" -var "row_lane_o"
