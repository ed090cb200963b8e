[tasks]
bmc default
cover default
long

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 26
long: mode bmc
long: depth 26

[engines]
smtbmc bitwuzla

[script]
read_verilog -lib <<EOT
module fakeram7_256x32 (output [31:0] rd_out, input [7:0] addr_in, input we_in, input [31:0] wd_in, input clk, input ce_in);
endmodule
EOT
read_slang -D SYNTHESIS -D FORMAL -I. --blackboxed-module plt_match_fetch --blackboxed-module plt_sort --blackboxed-module plt_match_write plt_pkg.sv plt_ram_1p.sv plt_fifo.sv plt_sort.sv plt_match_fetch.sv plt_match_write.sv plt_match_queue.sv plt_match.sv plt_match_formal.sv --top plt_match_formal
cutpoint -blackbox
prep -top plt_match_formal

[files]
../../rtl/plt_assert.svh
../../rtl/plt_pkg.sv
../../rtl/plt_ram_1p.sv
../../rtl/plt_fifo.sv
../../rtl/plt_sort.sv
../../rtl/plt_match_fetch.sv
../../rtl/plt_match_write.sv
../../rtl/plt_match_queue.sv
../../rtl/plt_match.sv
plt_match_formal.sv
