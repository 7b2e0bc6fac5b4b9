`verilator_config
// the testbench drives and samples the ports, watches the lookup key of the
// crossbar and reaches the RAM arrays, which are public in the RTL
public_flat_rw -module "lgs_stage" -var "*"
public_flat_rd -module "lgs_xbar_hash" -var "valid_o"
public_flat_rd -module "lgs_xbar_hash" -var "key_o"
