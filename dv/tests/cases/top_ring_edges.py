"""Measurement ring placed across a 4 KB boundary and sized so the second set wraps: no burst crosses either edge."""

SAMPLES = 4900
RING_BASE = 0x0000_FFF0
RING_SIZE = 0x1008


def build(case):
    reg = case.reg
    case.params.update(axi_latency=30, axi_aw_stall=30, axi_w_stall=30, axi_b_stall=10)
    case.noise(SAMPLES + 64)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(300, 4096)
    case.wait(800)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.w(case.queue_reg(0, reg.Q_READ_IDX), 2080)
    case.wait(4396 + 500)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), (2 * 2080) % RING_SIZE)
    case.r(case.queue_reg(0, reg.Q_STATUS), 0)

    case.check("host_log")
    case.check("ring_bursts", ring_base=RING_BASE, ring_size=RING_SIZE)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=4396, period=4096, first_offset=2080, first_sequence=1,
                            idle_channels=list(range(64)))])
    case.check("model")
