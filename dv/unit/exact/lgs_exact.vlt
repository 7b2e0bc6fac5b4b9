`verilator_config
// the testbench drives and samples the ports, follows the engine's writes, the
// stash and the scrub repairs, and reaches the RAM arrays, which are public in
// the RTL
public_flat_rw -module "lgs_exact" -var "*"
public_flat_rd -module "lgs_exact_engine" -var "state_q"
public_flat_rd -module "lgs_exact_path" -var "moves_q"
public_flat_rd -module "lgs_exact_path" -var "path_entry_q"
public_flat_rd -module "lgs_exact_stash" -var "valid_q"
public_flat_rd -module "lgs_exact_stash" -var "entry_q"
public_flat_rd -module "lgs_exact_drain" -var "try_q"
public_flat_rd -module "lgs_exact_drain" -var "clear_o"
public_flat_rd -module "lgs_exact_fix" -var "defer"
public_flat_rd -module "lgs_exact_fix" -var "rep_write"
public_flat_rd -module "lgs_exact_fix" -var "rep_evt_q"
public_flat_rd -module "lgs_exact_fix" -var "rep_evt_slot_q"
public_flat_rd -module "lgs_exact_fix" -var "pend_q"
public_flat_rd -module "lgs_exact_fix" -var "scan_q"
public_flat_rd -module "lgs_exact_fix" -var "rd_q"
public_flat_rd -module "lgs_exact_fix" -var "cap_q"
public_flat_rd -module "lgs_exact_fix" -var "wr_q"
