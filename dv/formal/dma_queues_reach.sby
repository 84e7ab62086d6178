# Reach, with both queues, the commit of a record written again after an
# error response and a cleared halt, for each queue. Both covers are reached
# in cycle 23, inside the 24 cycles of dma_queues_meas.sby and
# dma_queues_sym.sby. Cover by smtbmc and yices, 122 s on one core (249 s
# with the machine loaded).

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -I . jnd_ram_1r1w.v jnd_dma_queue.v jnd_dma.v dma_queues.sv --top dma_queues
prep -top dma_queues
async2sync

[files]
../../rtl/include/jnd_defs.vh
../../rtl/include/jnd_regs.vh
../../rtl/lib/jnd_ram_1r1w.v
../../rtl/host/jnd_dma_queue.v
../../rtl/host/jnd_dma.v
dma_queues.sv
