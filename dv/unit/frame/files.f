rtl/plt_pkg.sv
rtl/plt_ram_1p.sv
rtl/plt_fifo.sv
rtl/plt_gf256.sv
rtl/plt_rs_enc.sv
rtl/plt_frame.sv
