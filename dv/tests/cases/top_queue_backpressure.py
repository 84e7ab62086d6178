"""A full measurement ring under heavy AXI backpressure: the queue waits, one set waits in the DMA and one in the
measurement buffer, the next epoch is dropped whole, and the held sets land split across the ring end."""

SAMPLES = 17300
RING_BASE = 0x0005_0000
RING_SIZE = 6000
START = 300
PERIOD = 4096


def build(case):
    reg = case.reg
    case.params.update(axi_latency=100, axi_aw_stall=50, axi_w_stall=50, axi_b_stall=50)
    case.noise(SAMPLES + 64)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(START, PERIOD)

    # Sets 0 and 1 fit, set 2 waits in the DMA, set 3 in the measurement buffer, epoch 4 is dropped
    case.wait(START + 4 * PERIOD + 100)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 4160)
    case.r(reg.REG_EPOCH_DROP_COUNT, 1)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_EPOCH_DROP, 1 << reg.INT_EPOCH_DROP)
    case.w(case.queue_reg(0, reg.Q_READ_IDX), 4160)
    case.wait(START + 4 * PERIOD + 500)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), (4160 + 2 * 2080) % RING_SIZE)
    case.r(case.queue_reg(0, reg.Q_STATUS), 0)
    case.r(reg.REG_EPOCH_DROP_COUNT, 1)

    # The ring is reused, so only the two held sets are still whole at the end
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=START + 2 * PERIOD, period=PERIOD, first_offset=4160, first_sequence=2,
                            idle_channels=list(range(64))),
                       dict(count=1, start=START + 3 * PERIOD, period=PERIOD, first_offset=240, first_sequence=3,
                            idle_channels=list(range(64)))])
    case.check("model")
