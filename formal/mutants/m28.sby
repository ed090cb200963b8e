[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_fifo.sv plt_match_write.sv plt_match_write_mutant.sv plt_match_write_miter.sv --top plt_match_write_miter
prep -top plt_match_write_miter

[files]
plt_assert.svh
plt_pkg.sv
plt_fifo.sv
plt_match_write.sv
plt_match_write_mutant.sv
plt_match_write_miter.sv
