rtl/plt_pkg.sv
rtl/plt_sync.sv
rtl/plt_rst_sync.sv
