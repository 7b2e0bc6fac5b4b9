`verilator_config
// the top is linted over port stubs of its units, which are linted on their
// own, so a stub reads none of its inputs and drives none of its outputs
lint_off -rule UNUSEDSIGNAL -file "*_stub.sv"
lint_off -rule UNUSEDPARAM -file "*_stub.sv"
lint_off -rule UNDRIVEN -file "*_stub.sv"
