"""Two measurement epochs with every channel idle: record sets, write index and the measurement interrupt."""

SAMPLES = 4800
RING_BASE = 0x0004_0000
RING_SIZE = 0x0000_2000


def build(case):
    reg = case.reg
    case.params.update(axi_latency=40, axi_aw_stall=10, axi_w_stall=10, axi_b_stall=10)
    case.noise(SAMPLES + 64)

    case.queue(0, RING_BASE, RING_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_MEAS)
    case.epochs(300, 4096)
    case.wait(700)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_MEAS, 0x7FF07)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_MEAS)
    case.r(reg.REG_INT_STATUS, 0, 0x7FF07)
    # The reader keeps up, so the second set lands after the first
    case.w(case.queue_reg(0, reg.Q_READ_IDX), 2080)
    case.wait(4700)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 4160)
    case.r(reg.REG_EPOCH_DROP_COUNT, 0)
    case.r(case.queue_reg(0, reg.Q_DROP_COUNT), 0)

    case.check("host_log")
    case.check("irq", line=0, high=True, final=1)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=300, period=4096, idle_channels=list(range(64)))])
    case.check("model")
