"""Distinct strobe phases across two resets: phase registers and measurement headers (DR-6)."""

SAMPLES = 1350
RING_BASE = 0x0000_8000
RING_SIZE = 0x0000_4000


def build(case):
    reg = case.reg
    case.params.update(phase0=1, phase1=6, phase2=3, phase3=0)
    case.noise(2000)

    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(200, 4096)
    for k in range(4):
        case.rv(case.cond_reg(k, reg.COND_STROBE))
    case.wait(650)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(reg.REG_INT_STATUS, 0, 0x700)

    # WAIT then RESET puts the release 3 + 14 cycles after sample 660, so every phase moves by one
    case.wait(660)
    case.reset(14)
    case.wait(4)
    for k in range(4):
        case.rv(case.cond_reg(k, reg.COND_STROBE))
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(200, 4096)
    case.wait(650)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(reg.REG_INT_STATUS, 0, 0x700)
    for k in range(4):
        case.rv(case.cond_reg(k, reg.COND_STROBE))

    case.check("host_log")
    case.check("strobe_regs", min_reads=12, require_shift=True)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(segment=0, count=1, start=200, period=4096, idle_channels=list(range(64))),
                       dict(segment=1, count=1, start=200, period=4096, idle_channels=list(range(64)))])
