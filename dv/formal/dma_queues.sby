# DMA queues at small size, both queues sharing one DMA: nothing accepted is
# lost, reordered, written off its ring offset or committed twice under AXI
# backpressure and errors, and the B responses of the two queues never mix.
# Bounded proof of 21 cycles by abc bmc3, 225 s on one core (406 s with the
# machine loaded). The deeper runs of each queue alone are dma_queues_meas.sby and
# dma_queues_sym.sby.
#
# Sizes: 2-word measurement records in a 4-word FIFO, a 2-entry symbol FIFO,
# two bursts outstanding, rings of 48 and 40 bytes at 0x0FE8 and 0x2FE8, so
# that the second record of each ring crosses a 4 KB boundary and the third
# symbol record wraps at the ring end. The acquisition queue is disabled.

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
