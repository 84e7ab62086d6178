"""BOC(1,1) pilot and data codes with wide and odd tap offsets, tracked against the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402
from top_e5b_track import RING_BASE, RING_SIZE, fast_lock_profile  # noqa: E402

SAMPLES = 7000


def build(case):
    reg = case.reg
    defs = case.defs
    sat = Satellite(1, (0x0777, 0x1234), (0x0321, 0x2222), 255, 700.0, 450, boc=True)
    case.noise(SAMPLES + 64)
    sat.render(case)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    boc = (1 << defs.CFG_PILOT_BOC) | (1 << defs.CFG_DATA_BOC)
    taps = [(-127 & 0xFF) | ((-45 & 0xFF) << 8) | (3 << 16) | (45 << 24), 127,
            (-20 & 0xFF) | ((-10 & 0xFF) << 8) | (0 << 16) | (10 << 24), 20]
    for index, channel in enumerate((6, 7, 48, 49)):
        start, frac, phase = sat.aligned_start(400 + 30 * index)
        words = sat.words(case, start, frac, phase, sec, doppler_error=15.0 * index,
                          cfg_extra=boc if index < 3 else 0)
        words[defs.CTX_TAPS_LO] = taps[2 * (index % 2)]
        words[defs.CTX_TAPS_HI] = taps[2 * (index % 2) + 1]
        case.start_channel(channel, words)
    case.epochs(2500, 4096)
    case.wait(6900)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 4160)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=2500, period=4096, active_channels=[6, 7, 48, 49])])
    case.check("model")
