`verilator_config
// The upset tests force and release the copy flops, which Verilator counts as a second writer
lint_off -rule MULTIDRIVEN -file "*rtl/plt_tmr_reg.sv" -match "*'copy?_q'*"
