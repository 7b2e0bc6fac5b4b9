`verilator_config
hier_block -module "lgs_stage"
