"""Two E5b-like satellites with short codes tracked from a programmed start through every unit to memory."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 7000
CODE_LEN = 255
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
SYMBOL_BASE = 0x0003_0000
SYMBOL_SIZE = 0x0000_1000


def satellites():
    return {
        "a": Satellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), CODE_LEN, 1500.0, 600),
        "b": Satellite(0, (0x1F00, 0x00F1), (0x3003, 0x0ACE), CODE_LEN, -2200.0, 377, phase=1.0),
    }


def fast_lock_profile():
    words = tracking_profile(CODE_LEN / 10.23e6)
    words[9] = 32768 | (1 << 16)   # PLL_LOCK: cos 2phi over 0.5, short filter
    words[11] = 2 | (20 << 8)      # LADDER: phase lock after two updates
    return words


def build(case):
    reg = case.reg
    sats = satellites()
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    plan = {0: ("a", 40.0), 13: ("b", -60.0)}
    for channel, (name, error) in plan.items():
        start, frac, phase = sats[name].aligned_start(400)
        case.start_channel(channel, sats[name].words(case, start, frac, phase, sec, doppler_error=error))
    # A third channel on an input with noise only
    quiet = Satellite(1, (0x0055, 0x2AAA), (0x0101, 0x0202), CODE_LEN, 0.0, 0)
    case.start_channel(22, quiet.words(case, 420, 0, 0, sec))
    case.epochs(2500, 4096)
    case.wait(6900)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 4160)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_REFUSED_COUNT, 0)

    idle = [ch for ch in range(64) if ch not in (0, 13, 22)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=2500, period=4096, idle_channels=idle, active_channels=[0, 13, 22])])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=[0, 13])
    case.check("model")
