[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. --blackboxed-module plt_ram_1p --blackboxed-module plt_buf_walk plt_pkg.sv plt_ram_1p.sv plt_fifo.sv plt_buf_walk.sv plt_buf.sv plt_buf_formal.sv --top plt_buf_formal
cutpoint -blackbox
prep -top plt_buf_formal

[files]
../../rtl/plt_assert.svh
../../rtl/plt_pkg.sv
../../rtl/plt_ram_1p.sv
../../rtl/plt_fifo.sv
../../rtl/plt_buf_walk.sv
../../rtl/plt_buf.sv
plt_buf_formal.sv
