rtl/plt_pkg.sv
rtl/plt_gf256.sv
rtl/plt_rs_enc.sv
