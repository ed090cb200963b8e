rtl/plt_pkg.sv
rtl/plt_sync.sv
rtl/plt_fifo.sv
rtl/plt_fastor.sv
rtl/plt_coinc.sv
rtl/plt_trig.sv
