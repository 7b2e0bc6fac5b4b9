`verilator_config
// keep the decoder syndrome in its own variable; otherwise Verilator copies its
// parity tree into the correction of every data bit, and a private top-level
// build of the action memory grows to tens of megabytes of C++ per function
public_flat_rd -module "lgs_secded_dec" -var "syndrome"
public_flat_rd -module "lgs_secded_dec" -var "overall"
