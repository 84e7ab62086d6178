# M061: an absent input's select read as not blanked. The wipe-off and the
# accumulators against the mutant, six- and four-input builds. k-induction,
# k = 2. The local-oscillator table is mapped to logic, because as a ROM its
# contents would be free state in the induction step, different in each copy.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . jnd_engine_lo.v jnd_engine_wipe.v jnd_engine_wipe_mutant.v jnd_engine_acc.v M061.sv --top M061
prep -top M061
flatten
memory -nomap
memory_map
opt_clean
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/engine/jnd_engine_lo.v
rtl/engine/jnd_engine_wipe.v
rtl/engine/jnd_engine_acc.v
jnd_engine_wipe_mutant.v
M061.sv
