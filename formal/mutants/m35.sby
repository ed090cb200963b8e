[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_ram_1p.sv plt_fifo.sv plt_sync.sv plt_timebase.sv plt_buf_walk.sv plt_buf_walk_mutant.sv m35_miter.sv --top m35_miter
prep -top m35_miter
memory_map
setundef -zero -init

[files]
plt_assert.svh
plt_pkg.sv
plt_ram_1p.sv
plt_fifo.sv
plt_sync.sv
plt_timebase.sv
plt_buf_walk.sv
plt_buf_walk_mutant.sv
m35_miter.sv
