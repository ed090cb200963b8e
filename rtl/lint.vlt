`verilator_config
// The disable iff of every concurrent assertion samples the reset, which drives no logic.
lint_off -rule SYNCASYNCNET
