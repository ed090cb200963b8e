rtl/plt_pkg.sv
rtl/plt_reg_pkg.sv
rtl/plt_tmr_vote.sv
rtl/plt_tmr_reg.sv
rtl/plt_counters.sv
rtl/plt_ctl.sv
