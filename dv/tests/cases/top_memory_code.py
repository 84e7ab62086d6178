"""A pilot memory code loaded through the code RAM window, read back, and tracked against the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 6000
CODE_LEN = 255
BASE = 1022
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000


def build(case):
    reg = case.reg
    defs = case.defs
    chips = [int(c) for c in case.rng.integers(0, 2, CODE_LEN)]
    sat = Satellite(3, (0, 0), (0x02F0, 0x1111), CODE_LEN, 900.0, 500, pilot_chips=chips)
    sat.pilot = (BASE, 0, 0, 0, 0, 0)
    case.noise(SAMPLES + 64)
    sat.render(case)

    # The code wraps from the last RAM word to word 0
    words = case.memory_code(BASE, chips)
    case.r(reg.REG_MCODE_ADDR, (BASE + len(words)) % 1024, 0x3FF)
    case.w(reg.REG_MCODE_ADDR, BASE)
    for value in words:
        case.r(reg.REG_MCODE_DATA_LO, value & 0xFFFFFFFF)
        case.r(reg.REG_MCODE_DATA_HI, value >> 32)
    case.r(reg.REG_MCODE_ADDR, (BASE + len(words)) % 1024, 0x3FF)

    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    start, frac, phase = sat.aligned_start(300)
    case.start_channel(30, sat.words(case, start, frac, phase, sec, doppler_error=30.0,
                                     cfg_extra=1 << defs.CFG_PILOT_MEM))
    case.epochs(5500, 4096)
    case.wait(5950)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=5500, period=4096, active_channels=[30])])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, channels=[30])
    case.check("model")
