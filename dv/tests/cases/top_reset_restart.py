"""Reset in mid-tracking, then restart with the channels swapped between satellites (DR-2)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import plain_secondary  # noqa: E402
from top_e5b_track import RING_BASE, RING_SIZE, fast_lock_profile, satellites  # noqa: E402

RESET_SAMPLE = 3000
RESET_CYCLES = 13
SAMPLES = 6600


def program(case, plan, earliest, offset):
    sats = satellites()
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    for channel, name in plan.items():
        start, frac, phase = sats[name].aligned_start(earliest, offset)
        case.start_channel(channel, sats[name].words(case, start, frac, phase, sec, doppler_error=25.0))


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    for sat in satellites().values():
        sat.render(case)

    program(case, {0: "a", 13: "b"}, 400, 0)
    case.epochs(2500, 4096)
    case.wait(RESET_SAMPLE)
    case.reset(RESET_CYCLES)

    # WAIT then RESET puts cycle 0 at 8 * 3000 + 3 + 13, a whole number of samples into the timeline
    offset = (8 * RESET_SAMPLE + 3 + RESET_CYCLES) // 8
    case.r(case.channel_reg(0, case.defs.CTX_STATE), 0, 0xFF03)
    program(case, {0: "b", 13: "a"}, 300, offset)
    case.epochs(2500, 4096)
    case.wait(3400)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)

    idle = [ch for ch in range(64) if ch not in (0, 13)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(segment=0, count=1, start=2500, period=4096, idle_channels=idle, active_channels=[0, 13]),
                       dict(segment=1, count=1, start=2500, period=4096, idle_channels=idle,
                            active_channels=[0, 13])])
    case.check("model")
