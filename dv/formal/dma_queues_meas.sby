# The harness of dma_queues.sby with the measurement queue alone. Bounded proof
# of 24 cycles by abc bmc3, which takes in the commit of a record written
# again after an error response and a cleared halt: dma_queues_reach.sby
# reaches that commit in cycle 23 at the earliest. 207 s on one core of a
# loaded machine.

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -I . jnd_ram_1r1w.v jnd_dma_queue.v jnd_dma.v dma_queues.sv --top dma_queues -G QUEUES=1
prep -top dma_queues
async2sync

[files]
../../rtl/include/jnd_defs.vh
../../rtl/include/jnd_regs.vh
../../rtl/lib/jnd_ram_1r1w.v
../../rtl/host/jnd_dma_queue.v
../../rtl/host/jnd_dma.v
dma_queues.sv
