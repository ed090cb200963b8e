# RAM MACROS
# The ASAP7 fakeram macros are read as black boxes with the pins of their platform views, so
# the check runs without the PDK.
read_verilog -lib <<EOT
module fakeram7_256x32 (output [31:0] rd_out, input [7:0] addr_in, input we_in, input [31:0] wd_in, input clk, input ce_in);
endmodule
module fakeram_256x64 (output [63:0] rd_out, input [7:0] addr_in, input we_in, input [63:0] wd_in, input clk, input ce_in);
endmodule
module fakeram7_2048x39 (output [38:0] rd_out, input [10:0] addr_in, input we_in, input [38:0] wd_in, input clk, input ce_in);
endmodule
EOT

# DESIGN
read_slang -DSYNTHESIS -I rtl -f rtl/plt.f --top plt_top
hierarchy -check -top plt_top
proc
flatten
opt_clean

# CHECKS
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -width
