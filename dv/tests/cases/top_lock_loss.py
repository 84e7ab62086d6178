"""A tracked satellite disappears: loss of lock, its event, counter and channel, and the return to pull-in."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import plain_secondary  # noqa: E402
from top_e5b_track import RING_BASE, RING_SIZE, fast_lock_profile, satellites  # noqa: E402

SAMPLES = 8400
GONE = 4000


def build(case):
    reg = case.reg
    sats = satellites()
    # GONE counts correlator samples, which trail the front-end input by FE_DELAY
    sats["a"].until = GONE - case.defs.FE_DELAY
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    # A high lock threshold and a loss count of one, so noise alone drops lock within a few updates
    profile = fast_lock_profile()
    profile[9] = 58982 | (1 << 16)
    profile[11] = 2 | (1 << 8)
    sec = plain_secondary(case)
    case.profile(0, profile)
    case.queue(0, RING_BASE, RING_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_LOCK_LOSS)
    for channel, (name, error) in {0: ("a", 40.0), 13: ("b", -60.0)}.items():
        start, frac, phase = sats[name].aligned_start(400)
        case.start_channel(channel, sats[name].words(case, start, frac, phase, sec, doppler_error=error))
    case.epochs(3800, 4096)
    case.wait(8300)
    case.rv(reg.REG_LOCK_LOSS_COUNT)
    case.r(reg.REG_LOCK_LOSS_CHANNEL, 0, 0x3F)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_LOCK_LOSS, 1 << reg.INT_LOCK_LOSS)

    case.check("host_log")
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=0, channels=[0])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=[13])
    case.check("irq", line=3, high=True)
    case.check("read_at_least", addr=reg.REG_LOCK_LOSS_COUNT, minimum=1)
    case.check("model")
