`verilator_config
// the testbench drives and samples only the ports of lgs_tb; the RAM arrays
// of the backdoor are public in the wrappers
public_flat_rw -module "lgs_tb" -var "*"
