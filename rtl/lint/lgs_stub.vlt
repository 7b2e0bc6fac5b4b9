`verilator_config
// lgs_top is linted over port stubs of its units, which are linted on their
// own, so a stub reads none of its inputs and drives none of its outputs
lint_off -rule UNUSEDSIGNAL -file "*/lint/stubs/*"
lint_off -rule UNUSEDPARAM -file "*/lint/stubs/*"
lint_off -rule UNDRIVEN -file "*/lint/stubs/*"
// the constants of a unit package are read inside the stubbed units
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
