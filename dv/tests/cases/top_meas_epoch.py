"""Measurement epoch with four channels active on noise: records bit-exact against the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (E5B_CHIP_RATE, carrier_rate_word, code_rate_word, e5b_code, plain_secondary,  # noqa: E402
                    tracking_profile)

SAMPLES = 3000
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
CHANNELS = {0: (0, 0x0123, 0x3ABC, 1500.0), 9: (1, 0x1F00, 0x00F1, -2750.0), 18: (2, 0x2222, 0x1111, 400.0),
            27: (3, 0x0ACE, 0x3001, 0.0)}


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(255 / 10.23e6))
    case.queue(0, RING_BASE, RING_SIZE)
    for index, (channel, (fe_input, init_a, init_b, doppler)) in enumerate(CHANNELS.items()):
        words = case.channel_words(255, e5b_code(init_a, init_b), fe_input=fe_input, sec=sec,
                                   carr_rate=carrier_rate_word(doppler), code_rate=code_rate_word(E5B_CHIP_RATE),
                                   start_frac=0x4000_0000 * index, start_phase=0x1000_0000 * index,
                                   start_sample=500 + 7 * index)
        case.start_channel(channel, words)
    case.epochs(2600, 4096)
    case.wait(2950)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(reg.REG_LATE_COUNT, 0)

    idle = [ch for ch in range(64) if ch not in CHANNELS]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=2600, period=4096, idle_channels=idle, active_channels=list(CHANNELS))])
    case.check("model")
