`verilator_config
// the package carries constants for every unit and for the register header; a
// single unit build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*lgs_pkg.sv"
// assertion disable conditions sample the asynchronous reset in the clocked
// property context, which is intended
lint_off -rule SYNCASYNCNET
// the egress metadata field names follow the interface document (queue)
lint_off -rule SYMRSVDWORD -file "*lgs_pkg.sv"
