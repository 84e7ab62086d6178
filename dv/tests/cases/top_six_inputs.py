"""All six inputs at six strobe phases, an E5b-like satellite tracked on each, records and dumps against the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 7000
CODE_LEN = 255
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
PHASES = (0, 5, 2, 7, 3, 6)
EPOCH_START = 2500
EPOCH_PERIOD = 4096

# Input, channel, code registers, Doppler, first epoch sample, carrier phase and start error of each satellite
PLAN = (
    (0, 0, (0x0123, 0x3ABC), (0x02F0, 0x1111), 1500.0, 600, 0.0, 40.0),
    (1, 11, (0x1F00, 0x00F1), (0x3003, 0x0ACE), -2200.0, 377, 1.0, -60.0),
    (2, 22, (0x0A5A, 0x1234), (0x0777, 0x2121), 800.0, 451, 2.0, 30.0),
    (3, 33, (0x3C3C, 0x0F0F), (0x1010, 0x0303), -1300.0, 523, 0.5, -40.0),
    (4, 44, (0x2468, 0x1357), (0x0C0C, 0x3131), 2600.0, 299, 1.5, 50.0),
    (5, 55, (0x1111, 0x2222), (0x3333, 0x0444), -700.0, 612, 2.5, -30.0),
)


def build(case):
    reg = case.reg
    case.phases(PHASES)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    channels = []
    for fe_input, channel, pilot, data, doppler, epoch, phase, error in PLAN:
        sat = Satellite(fe_input, pilot, data, CODE_LEN, doppler, epoch, phase=phase)
        sat.render(case)
        start, frac, carrier = sat.aligned_start(400)
        case.start_channel(channel, sat.words(case, start, frac, carrier, sec, doppler_error=error))
        channels.append(channel)
    case.epochs(EPOCH_START, EPOCH_PERIOD)

    # Every input's strobe phase, once all of them have strobed
    case.wait(300)
    case.r(reg.REG_CAPS, 6 << reg.CAPS_INPUTS_LSB, 0xF << reg.CAPS_INPUTS_LSB)
    for fe_input in range(6):
        case.rv(case.cond_reg(fe_input, reg.COND_STROBE))

    case.wait(6900)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2 * 2080)
    case.r(reg.REG_REFUSED_COUNT, 0)
    for fe_input in range(6):
        case.rv(case.cond_reg(fe_input, reg.COND_STROBE))

    idle = [ch for ch in range(64) if ch not in channels]
    case.check("host_log")
    case.check("strobe_regs", min_reads=12)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=channels)])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=channels)
    case.check("dumps", channels=channels, min_dumps=18)
    case.check("model")
