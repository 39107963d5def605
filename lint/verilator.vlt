`verilator_config
// Every waiver names the rule, the file and the reason.
