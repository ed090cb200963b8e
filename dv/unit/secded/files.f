rtl/plt_pkg.sv
rtl/plt_secded_enc.sv
rtl/plt_secded_dec.sv
