# M015: the response tag reset to all ones. k-induction, k = 2.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . jnd_code_rr.v jnd_code_ram_bank.v jnd_code_ram_bank_mutant.v M015.sv --top M015
hierarchy -top M015
proc
setundef -undriven -anyseq
prep -top M015
flatten
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/code/jnd_code_rr.v
rtl/code/jnd_code_ram_bank.v
jnd_code_ram_bank_mutant.v
M015.sv
