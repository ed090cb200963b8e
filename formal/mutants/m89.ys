# DESIGN AND MUTANT
read_slang -D SYNTHESIS -I. plt_pkg.sv plt_sync.sv plt_fifo.sv plt_fastor.sv plt_coinc.sv plt_trig.sv --top plt_trig
hierarchy -top plt_trig
proc
flatten
async2sync
rename plt_trig gold
design -stash gold
read_slang -D SYNTHESIS -I. plt_pkg.sv plt_sync.sv plt_fifo.sv plt_fastor.sv plt_coinc.sv plt_trig_mutant.sv --top plt_trig_mutant
hierarchy -top plt_trig_mutant
proc
flatten
async2sync
rename plt_trig_mutant gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# EQUIVALENCE
# Registers match by name, so every register pair and output is proved from equal registers one
# step before, which with equal reset values is sequential equivalence.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
