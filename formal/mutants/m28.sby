[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_fifo.sv plt_match_write.sv plt_match_write_mutant.sv m28_miter.sv --top m28_miter
prep -top m28_miter

[files]
plt_assert.svh
plt_pkg.sv
plt_fifo.sv
plt_match_write.sv
plt_match_write_mutant.sv
m28_miter.sv
