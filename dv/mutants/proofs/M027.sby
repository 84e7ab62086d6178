# M027: the ring-fit difference without its reset. k-induction, k = 2.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . jnd_dma_queue.v jnd_dma_queue_mutant.v M027.sv --top M027
hierarchy -top M027
proc
setundef -undriven -anyseq
prep -top M027
flatten
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/include/jnd_regs.vh
rtl/host/jnd_dma_queue.v
jnd_dma_queue_mutant.v
M027.sv
