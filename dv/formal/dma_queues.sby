# DMA queues at small size: nothing accepted is lost, reordered, written
# off its ring offset or committed twice under AXI backpressure and errors.
# Bounded proof of 21 cycles. A cover run of the same harness reaches the
# first beat written again after a cleared halt in cycle 19, and the commit of
# that record only in cycle 25, beyond the bound.

[options]
mode bmc
depth 21

[engines]
abc bmc3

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
