[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I. plt_pkg.sv plt_secded_enc.sv plt_secded_dec.sv plt_secded_dec_mutant.sv m77_miter.sv --top m77_miter
prep -top m77_miter

[files]
plt_assert.svh
plt_pkg.sv
plt_secded_enc.sv
plt_secded_dec.sv
plt_secded_dec_mutant.sv
m77_miter.sv
