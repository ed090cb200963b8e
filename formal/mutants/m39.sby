[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_fifo.sv plt_census.sv plt_census_mutant.sv m39_miter.sv --top m39_miter
prep -top m39_miter
memory_map
setundef -zero -init

[files]
plt_assert.svh
plt_pkg.sv
plt_fifo.sv
plt_census.sv
plt_census_mutant.sv
m39_miter.sv
