"""Warm starts in the locked stage with long pilot and short data integration: symbols and measurements (DR-4)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 16000
CODE_LEN = 255
PILOT_SEC = [0, 1, 1, 0]
DATA_SEC = [0, 1]
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_0400


def chips_value(chips):
    return sum(bit << index for index, bit in enumerate(chips))


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=120, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    bits = [int(b) for b in case.rng.integers(0, 2, 64)]
    sats = {
        0: Satellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), CODE_LEN, 1500.0, 600, pilot_secondary=PILOT_SEC,
                     data_secondary=DATA_SEC, data_bits=bits),
        21: Satellite(2, (0x1F00, 0x00F1), (0x3003, 0x0ACE), CODE_LEN, -800.0, 377, phase=2.0,
                      pilot_secondary=PILOT_SEC, data_secondary=DATA_SEC, data_bits=bits[::-1]),
    }
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    case.secondary_entry(1, chips_value(PILOT_SEC))
    case.secondary_entry(2, chips_value(DATA_SEC))
    sec = ((1 << defs.SEC_PILOT_IDX_LSB) | (len(PILOT_SEC) << defs.SEC_PILOT_LEN_LSB)
           | (2 << defs.SEC_DATA_IDX_LSB) | (len(DATA_SEC) << defs.SEC_DATA_LEN_LSB))
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_SYMBOL)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 40 * channel)
        epoch = sat.epoch_at(start + 1)
        warm = ((3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN)
                | ((epoch % len(PILOT_SEC)) << defs.WARM_PILOT_OFF_LSB)
                | ((epoch % len(DATA_SEC)) << defs.WARM_DATA_OFF_LSB)
                | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG))
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=10.0,
                                              pilot_len=len(PILOT_SEC), data_len=len(DATA_SEC), warm=warm))
    case.epochs(6000, 8192)
    case.wait(15900)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_SYMBOL, 1 << reg.INT_SYMBOL)
    case.rv(case.queue_reg(1, reg.Q_WRITE_IDX))

    idle = [ch for ch in range(64) if ch not in sats]
    case.check("host_log")
    case.check("irq", line=1, high=True)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=6000, period=8192, idle_channels=idle, active_channels=list(sats))])
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(sats), min_count=6)
    case.check("model")
