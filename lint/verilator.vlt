`verilator_config
// Every waiver names the rule, the file and the reason.
// The synchronized reset drives asynchronous resets in the units and is also sampled by the
// disable iff of their assertions, which Verilator reports as a mixed use.
lint_off -rule SYNCASYNCNET -file "*rtl/common/rsf_reset_sync.sv"
