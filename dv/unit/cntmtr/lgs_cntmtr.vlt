`verilator_config
// the testbench drives and samples the ports and reaches the RAM arrays, which
// are public in the RTL
public_flat_rw -module "lgs_cntmtr" -var "*"
