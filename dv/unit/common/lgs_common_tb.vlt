`verilator_config
// the testbench drives and samples only the ports
public_flat_rw -module "lgs_common_tb" -var "*"
