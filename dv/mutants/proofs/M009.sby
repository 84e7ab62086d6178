# M009: the written count reset to all ones. k-induction, k = 2.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . jnd_meas.v jnd_meas_mutant.v M009.sv --top M009
hierarchy -top M009
proc
setundef -undriven -anyseq
prep -top M009
flatten
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/meas/jnd_meas.v
jnd_meas_mutant.v
M009.sv
