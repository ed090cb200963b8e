rtl/plt_pkg.sv
rtl/plt_sync.sv
rtl/plt_timebase.sv
rtl/plt_cap.sv
