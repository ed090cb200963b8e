[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_reg_pkg.sv plt_tmr_vote.sv plt_tmr_reg.sv plt_counters.sv plt_ctl.sv plt_ctl_mutant.sv m45_miter.sv --top m45_miter
prep -top m45_miter
memory_map
setundef -zero -init

[files]
plt_assert.svh
plt_pkg.sv
plt_reg_pkg.sv
plt_tmr_vote.sv
plt_tmr_reg.sv
plt_counters.sv
plt_ctl.sv
plt_ctl_mutant.sv
m45_miter.sv
