"""DC removal and frequency translation in the conditioning ahead of two tracked channels, against the model."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import SAMPLE_RATE, Satellite, plain_secondary  # noqa: E402
from top_e5b_track import RING_BASE, RING_SIZE, fast_lock_profile  # noqa: E402

SAMPLES = 7000
IF_HZ = 250e3


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sats = [Satellite(2, (0x0123, 0x3ABC), (0x02F0, 0x1111), 255, 1500.0 + IF_HZ, 600),
            Satellite(2, (0x1F00, 0x00F1), (0x3003, 0x0ACE), 255, -2200.0 + IF_HZ, 377, phase=1.0)]
    for sat in sats:
        sat.render(case)
    entry = case.fe[2]
    total = entry["signal"] + entry["noise"] + 1.3
    entry["i"] = np.clip(np.round(total.real), -8, 7).astype(np.int64)
    entry["q"] = np.clip(np.round(total.imag), -8, 7).astype(np.int64)

    nco = int(round(IF_HZ / SAMPLE_RATE * (1 << 32)))
    case.w(case.cond_reg(2, reg.COND_NCO_RATE), nco)
    case.w(case.cond_reg(2, reg.COND_CTRL), 0x3 | (6 << reg.COND_DC_SHIFT_LSB) | (10 << reg.COND_AGC_WINDOW_LSB))
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    for channel, sat in zip((5, 40), sats):
        sat.doppler -= IF_HZ
        start, frac, phase = sat.aligned_start(400)
        # The mixer's phase starts at 0 on the sample of its first write, which the loop pulls in
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=20.0))
    case.epochs(2500, 4096)
    case.wait(6900)
    case.rv(case.cond_reg(2, reg.COND_DC_I))
    case.rv(case.cond_reg(2, reg.COND_DC_Q))
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 4160)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=2500, period=4096, active_channels=[5, 40])])
    case.check("model")
