# M072: the stopping flag without its reset. k-induction, k = 2.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . jnd_dma_queue.v jnd_dma_queue_mutant.v M072.sv --top M072
hierarchy -top M072
proc
setundef -undriven -anyseq
prep -top M072
flatten
async2sync

[files]
rtl/include/jnd_defs.vh
rtl/include/jnd_regs.vh
rtl/host/jnd_dma_queue.v
jnd_dma_queue_mutant.v
M072.sv
