"""Missing and double strobes: counts, events, and no count before an input's first strobe."""

SAMPLES = 500


def build(case):
    reg = case.reg
    case.params.update(phase0=2, phase1=6, phase2=7, phase3=4)
    case.noise(SAMPLES + 64)
    for period in (100, 150):
        case.missing(0, period)
    for period in (120, 121, 122):
        case.double(1, period, -3, 5)
    case.missing(2, 300)
    # Input 3 is silent at first, which must not count as missing
    for period in range(0, 10):
        case.missing(3, period)

    case.wait(450)
    expected = {0: (2, 0), 1: (0, 3), 2: (1, 0), 3: (0, 0)}
    for k, (miss, double) in expected.items():
        case.r(case.cond_reg(k, reg.COND_MISS_COUNT), miss)
        case.r(case.cond_reg(k, reg.COND_DOUBLE_COUNT), double)
        case.rv(case.cond_reg(k, reg.COND_STROBE))
    events = (1 << reg.INT_STROBE_MISS) | (1 << reg.INT_STROBE_DOUBLE)
    case.r(reg.REG_INT_STATUS, events, events)

    case.check("host_log")
    case.check("strobe_regs", min_reads=4)
