# M001: the next-epoch register without its reset. k-induction, k = 4.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . jnd_sync.v jnd_timebase.v jnd_timebase_mutant.v M001.sv --top M001
prep -top M001
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/lib/jnd_sync.v
rtl/front/jnd_timebase.v
jnd_timebase_mutant.v
M001.sv
