`verilator_config
// the testbench drives and samples the ports and counts the buffer's bank writes
public_flat_rw -module "lgs_port_in_tb" -var "*"
public_flat_rw -module "lgs_port_in_buf" -var "bank_write"
