"""An epoch start already past is skipped to the next period, and a period under 4,096 acts as 4,096."""

SAMPLES = 8700
RING_BASE = 0x0000_4000
RING_SIZE = 0x0000_2000


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    case.queue(0, RING_BASE, RING_SIZE)
    case.wait(50)
    case.w(reg.REG_EPOCH_START_LO, 10)
    case.w(reg.REG_EPOCH_START_HI, 0)
    case.w(reg.REG_EPOCH_PERIOD, 1000)
    case.w(reg.REG_EPOCH_CTRL, 1)
    case.r(reg.REG_EPOCH_PERIOD, 1000)
    case.wait(4000)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 0)
    case.wait(8600)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 4160)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=10 + 4096, period=4096, idle_channels=list(range(64)))])
    case.check("model")
