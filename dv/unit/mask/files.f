rtl/plt_pkg.sv
rtl/plt_fifo.sv
rtl/plt_ram_1p.sv
rtl/plt_secded_enc.sv
rtl/plt_secded_dec.sv
rtl/plt_mask_bank.sv
rtl/plt_mask_sweep.sv
rtl/plt_census.sv
rtl/plt_mask.sv
