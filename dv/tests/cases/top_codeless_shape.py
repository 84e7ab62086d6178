"""Passive codeless monitoring of a BOC component with a random code, aided by a locked E5b-like channel.

The 21-delay records must match the model bit for bit, come in among the aiding channel's symbols,
and show the squared subcarrier correlation peaking at the prompt with a steady carrier phase,
although the monitored carrier is 1.0625 times the aiding one.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import MonitoredComponent, Satellite, code_rate_word, exact_doppler, E5B_CHIP_RATE  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 6200
CODE_LEN = 52
PILOT_SEC = [0, 1, 1, 0]
DATA_SEC = [0, 1]
AID = 13
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_4000
CARRIER_RATIO = 0x8800


def chips_value(chips):
    return sum(bit << index for index, bit in enumerate(chips))


def scene(case, doppler=431000.0, fe_input=1):
    """The satellite (E5b-like open-service pair) and the monitored component, rendered on one input."""
    bits = [int(b) for b in case.rng.integers(0, 2, 64)]
    sat = Satellite(fe_input, (0x0123, 0x3ABC), (0x02F0, 0x1111), CODE_LEN, exact_doppler(doppler), 600,
                    pilot_secondary=PILOT_SEC, data_secondary=DATA_SEC, data_bits=bits)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    return sat


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64)
    sat = scene(case)
    sat.render(case)
    monitored = MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=1.0)], seed=11,
                                   carrier_ratio=CARRIER_RATIO / 0x8000)
    monitored.render(case)
    for period in range(3000, 3012):
        case.missing(1, period)

    case.secondary_entry(1, chips_value(PILOT_SEC))
    case.secondary_entry(2, chips_value(DATA_SEC))
    sec = ((1 << defs.SEC_PILOT_IDX_LSB) | (len(PILOT_SEC) << defs.SEC_PILOT_LEN_LSB)
           | (2 << defs.SEC_DATA_IDX_LSB) | (len(DATA_SEC) << defs.SEC_DATA_LEN_LSB))
    case.profile(0, fast_lock_profile())
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)

    # the aiding channel starts locked, so its data symbols share the queue with the monitor's entries
    start, frac, phase = sat.aligned_start(500)
    epoch = sat.epoch_at(start + 1)
    warm = ((3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | ((epoch % len(PILOT_SEC)) << defs.WARM_PILOT_OFF_LSB)
            | ((epoch % len(DATA_SEC)) << defs.WARM_DATA_OFF_LSB) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG))
    case.start_channel(AID, sat.words(case, start, frac, phase, sec, doppler_error=10.0, pilot_len=len(PILOT_SEC),
                                      data_len=len(DATA_SEC), warm=warm))
    case.monitor(aid=AID, chip_ratio=0x0800, carr_ratio=CARRIER_RATIO, carr_offset=0x2000_0000,
                 spacing=round(2 ** 32 / 80), subcarrier=4, sll_tap=2, ctrl=0x0201)
    case.rv(case.monitor_reg(reg.MON_CTRL))
    case.rv(case.monitor_reg(reg.MON_SUBCARRIER))
    case.re(case.monitor_reg(0x40))
    case.we(case.monitor_reg(reg.MON_STATUS), 1)
    case.wait(2500)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.wait(6100)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    case.r(case.monitor_reg(reg.MON_BREAK_COUNT), 0)

    case.check("host_log")
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=[AID], min_count=3,
               monitor_entries=True)
    case.check("case", module="top_codeless_shape", function="check_shape", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE, min_records=8)
    case.check("model")


def check_shape(directory, check, harness):
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    if len(records) < check["min_records"]:
        raise harness.Failure(f"{len(records)} monitor records, expected at least {check['min_records']}")
    if [r["first"] for r in records] != [1] + [0] * (len(records) - 1):
        raise harness.Failure("FIRST must be set on the first record only")
    odd = [r["seq"] for r in records if r["channel"] != AID or r["int_len"] != 2 or r["flags"] or r["pll_close"]
           or r["sll_close"] or any(r["sat"])]
    if odd:
        raise harness.Failure(f"records {odd} have another channel, length, flags or loop setting")

    # magnitudes of the squared correlation, from the sums, over all records but the first
    shapes = np.array([[abs(complex(sr, si)) for sr, si in zip(r["sr"], r["si"])] for r in records[1:]])
    shape = (shapes / shapes.max(axis=1, keepdims=True)).mean(axis=0)
    peak = int(np.argmax(shape))
    if abs(peak - 10) > 2 or shape[10] < 2 * max(shape[0], shape[20]):
        raise harness.Failure(f"mean shape peaks at delay {peak}, prompt {shape[10]:.2f} against far delays "
                              f"{shape[0]:.2f} and {shape[20]:.2f}")
    phases = np.array([r["e_p16"] for r in records[1:]]) / 65536
    if np.std(phases) > 0.03:
        raise harness.Failure(f"carrier phase of the squared prompt spreads by {np.std(phases):.3f} cycle")
    return (f"{len(records)} records, mean shape peaks at delay {peak} ({shape[10]:.2f} at the prompt, "
            f"{shape[0]:.2f} and {shape[20]:.2f} at delays 0 and 20), carrier phase spread {np.std(phases):.4f} cycle")
