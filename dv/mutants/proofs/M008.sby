# M008: the skid word without its reset. k-induction, k = 2.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . jnd_meas.v jnd_meas_mutant.v M008.sv --top M008
hierarchy -top M008
proc
setundef -undriven -anyseq
prep -top M008
flatten
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/meas/jnd_meas.v
jnd_meas_mutant.v
M008.sv
