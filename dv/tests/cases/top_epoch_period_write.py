"""EPOCH_PERIOD and EPOCH_START rewritten while epochs run, once between epochs and once in the epoch sample
itself, with no EPOCH_CTRL write: the schedule keeps the period and start of its arm."""

SAMPLES = 9600
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
FIRST_EPOCH = 200
PERIOD = 4096


def build(case):
    reg = case.reg
    case.params.update(axi_latency=20, host_skew=0)
    case.noise(SAMPLES + 64)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(FIRST_EPOCH, PERIOD)

    # Between the first two epochs
    case.wait(FIRST_EPOCH + 500)
    case.w(reg.REG_EPOCH_PERIOD, 6000)
    case.w(reg.REG_EPOCH_START_LO, FIRST_EPOCH + 5000)

    # In the second epoch sample, while the next epoch is being added up. With the host's skew off
    # the read moves the write to the phases of the add.
    case.wait(FIRST_EPOCH + PERIOD - 1)
    case.r(reg.REG_SCRATCH, 0)
    case.w(reg.REG_EPOCH_PERIOD, 0x0001_2345)
    case.wait(SAMPLES - 40)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=3, start=FIRST_EPOCH, period=PERIOD, idle_channels=list(range(64)))])
    case.check("model")
