"""64 warm-started channels on eight satellites: symbols and measurements through one master under stalls and 200-cycle latency, with the epoch figure measured while symbols compete."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402
from top_symbols_warm import DATA_SEC, PILOT_SEC, chips_value  # noqa: E402

SAMPLES = 12000
CODE_LEN = 255
EPOCH = 8000
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000
SYMBOL_BASE = 0x0020_0000
SYMBOL_SIZE = 0x0000_8000


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=200, axi_aw_stall=30, axi_w_stall=30, axi_b_stall=30, host_skew=0)
    case.noise(SAMPLES + 64)
    sats = []
    for index in range(8):
        bits = [int(b) for b in case.rng.integers(0, 2, 64)]
        sat = Satellite(index % 4, (0x0101 + 0x345 * index, 0x3F0F - 0x123 * index),
                        (0x0ACE + 0x211 * index, 0x1357 + 0x97 * index), CODE_LEN, -3000.0 + 830.0 * index,
                        200 + 61 * index, amplitude=0.8, phase=0.7 * index, pilot_secondary=PILOT_SEC,
                        data_secondary=DATA_SEC, data_bits=bits)
        sat.render(case)
        sats.append(sat)

    case.secondary_entry(1, chips_value(PILOT_SEC))
    case.secondary_entry(2, chips_value(DATA_SEC))
    sec = ((1 << defs.SEC_PILOT_IDX_LSB) | (len(PILOT_SEC) << defs.SEC_PILOT_LEN_LSB)
           | (2 << defs.SEC_DATA_IDX_LSB) | (len(DATA_SEC) << defs.SEC_DATA_LEN_LSB))
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    for channel in range(64):
        sat = sats[channel % 8]
        start, frac, phase = sat.aligned_start(1800)
        epoch = sat.epoch_at(start + 1)
        warm = ((3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN)
                | ((epoch % len(PILOT_SEC)) << defs.WARM_PILOT_OFF_LSB)
                | ((epoch % len(DATA_SEC)) << defs.WARM_DATA_OFF_LSB)
                | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG))
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0 * (channel // 8),
                                              pilot_len=len(PILOT_SEC), data_len=len(DATA_SEC), warm=warm))
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.epochs(EPOCH, 4096)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_EPOCH_DROP_COUNT, 0)
    case.r(case.queue_reg(1, reg.Q_DROP_COUNT), 0)
    case.r(case.queue_reg(0, reg.Q_STATUS), 0)
    case.r(case.queue_reg(1, reg.Q_STATUS), 0)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=EPOCH, period=4096, active_channels=list(range(64)))])
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(range(64)), min_count=128)
    case.check("epoch_latency", ring_base=RING_BASE, epoch_sample=EPOCH, limit=9000)
    case.check("model")
