[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_verilog -lib <<EOT
module fakeram7_256x32 (output [31:0] rd_out, input [7:0] addr_in, input we_in, input [31:0] wd_in, input clk, input ce_in);
endmodule
EOT
read_slang -D SYNTHESIS -D FORMAL -I. --blackboxed-module plt_sort plt_pkg.sv plt_ram_1p.sv plt_fifo.sv plt_sort.sv plt_match_fetch.sv plt_match_write.sv plt_match_queue.sv plt_match.sv plt_match_mutant.sv m94_miter.sv --top m94_miter
cutpoint -blackbox
prep -top m94_miter
memory_map
setundef -zero -init

[files]
plt_assert.svh
plt_pkg.sv
plt_ram_1p.sv
plt_fifo.sv
plt_sort.sv
plt_match_fetch.sv
plt_match_write.sv
plt_match_queue.sv
plt_match.sv
plt_match_mutant.sv
m94_miter.sv
