`verilator_config
// The disable iff of every concurrent assertion samples the reset, which drives no logic.
lint_off -rule SYNCASYNCNET
// plt_match and plt_match_queue name their queue size parameters after the package constants they
// default to, so a proof can shrink the queue without renaming anything in the body.
lint_off -rule VARHIDDEN -file "*rtl/plt_match.sv" -match "*'QueueDepth'*"
lint_off -rule VARHIDDEN -file "*rtl/plt_match.sv" -match "*'SkipDepth'*"
lint_off -rule VARHIDDEN -file "*rtl/plt_match_queue.sv" -match "*'QueueDepth'*"
lint_off -rule VARHIDDEN -file "*rtl/plt_match_queue.sv" -match "*'SkipDepth'*"
