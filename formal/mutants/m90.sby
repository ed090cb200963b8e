[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_sync.sv plt_fifo.sv plt_fastor.sv plt_coinc.sv plt_trig.sv plt_trig_mutant.sv m90_miter.sv --top m90_miter
prep -top m90_miter
memory_map
setundef -zero -init

[files]
plt_assert.svh
plt_pkg.sv
plt_sync.sv
plt_fifo.sv
plt_fastor.sv
plt_coinc.sv
plt_trig.sv
plt_trig_mutant.sv
m90_miter.sv
