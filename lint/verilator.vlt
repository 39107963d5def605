`verilator_config
// Every waiver names the rule, the file and the reason.
// The synchronized reset drives asynchronous resets in the units and is also sampled by the
// disable iff of their assertions, which Verilator reports as a mixed use.
lint_off -rule SYNCASYNCNET -file "*rtl/common/rsf_reset_sync.sv"
// The package carries constants for every build and for the testbench, so each build leaves
// some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/rsf_pkg.sv"
// The size helpers take the whole configuration struct and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsf_pkg.sv" -match "*function variable*cfg*"
