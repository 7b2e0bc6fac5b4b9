`verilator_config
// the testbench drives and samples only the ports
public_flat_rw -module "lgs_action_alu" -var "*"
