"""The codeless PLL and the SLL pull in from a stated offset.

The monitor starts with its replica 0.05 monitored chip ahead of the BOC component and its carrier
0.1 cycle behind. Both loops are closed, and the records must match the model bit for bit. The
aiding channel's loop gains are 0, so it holds the exact code and carrier rates of the open-service
component, and what is left to pull in is the monitor's own offset.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (MonitoredComponent, Satellite, code_rate_word, exact_doppler, plain_secondary,  # noqa: E402
                    E5B_CHIP_RATE, SAMPLE_RATE)
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 10200
CODE_LEN = 52
AID = 45
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_8000
DOPPLER = 431000.0
PHASE = 0.4
MONITOR_PHASE = 1.0
CODE_LEAD = 0.05
CARRIER_ERROR = 0.1
# second-order codeless PLL: 0.3 of the error per update in phase and 0.005 in rate over an
# integration (2.5 us); first-order SLL taking about 0.15 of the error per update
PLL_K1 = 19661 | (16 << 16)
PLL_K2 = 18772 | (2 << 16)
SLL_K1 = 1200 | (0 << 16)
SETTLED = 10


def satellite():
    sat = Satellite(0, (0x1F00, 0x00F1), (0x3003, 0x0ACE), CODE_LEN, exact_doppler(DOPPLER), 377, phase=PHASE)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    return sat


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sat = satellite()
    sat.render(case)
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=MONITOR_PHASE)],
                       seed=12).render(case)
    sec = plain_secondary(case)
    case.profile(0, [0] * 8 + fast_lock_profile()[8:])
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    start, frac, phase = sat.aligned_start(450)
    case.start_channel(AID, sat.words(case, start, frac, phase, sec))

    # the aiding NCO sits a quarter cycle ahead of the open-service carrier (pilot on I), so this
    # offset starts the monitor's carrier CARRIER_ERROR behind the monitored one
    offset = (MONITOR_PHASE / (2 * math.pi) - 0.25 - CARRIER_ERROR) % 1.0
    case.monitor(aid=AID, chip_ratio=0x0800, carr_ratio=0x8000, code_offset=round(CODE_LEAD * 2 ** 32),
                 carr_offset=round(offset * 2 ** 32), spacing=round(2 ** 32 / 80), subcarrier=4, sll_tap=4,
                 pll_k1=PLL_K1, pll_k2=PLL_K2, sll_k1=SLL_K1, ctrl=0x0107)
    case.wait(SAMPLES - 100)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    case.rv(case.monitor_reg(reg.MON_STATUS))

    case.check("host_log")
    case.check("case", module="top_codeless_pullin", function="check_pull_in", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE, min_records=28)
    case.check("model")


def carrier_error(record):
    """Monitored carrier minus the monitor's PHI on n_end, in cycles, modulo half a cycle (the squaring)."""
    sat = satellite()
    truth = sat.doppler * record["n_end"] / SAMPLE_RATE + (PHASE + MONITOR_PHASE) / (2 * math.pi)
    return (truth - record["phi_end"] / 2 ** 48 + 0.25) % 0.5 - 0.25


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def check_pull_in(directory, check, harness):
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    if len(records) < check["min_records"]:
        raise harness.Failure(f"{len(records)} monitor records, expected at least {check['min_records']}")
    first, settled = records[0], records[-SETTLED:]
    if any(r["flags"] for r in records) or not all(r["pll_close"] and r["sll_close"] for r in records):
        raise harness.Failure("a record has flags or open loops")
    if first["e_s16"] > -5000:
        raise harness.Failure(f"the first SLL error {first['e_s16']} does not show the replica ahead")
    start_error = carrier_error(first)
    errors = np.array([carrier_error(r) for r in settled])
    # the aiding code is exact, so the replica leads by the code offset plus tau
    leads = CODE_LEAD + np.array([signed32(r["tau"]) for r in settled]) / 2 ** 32
    summary = (f"carrier error {start_error:+.3f} cycle and replica lead {CODE_LEAD} chip on the first record; "
               f"over the last {SETTLED} records the carrier error is {errors.mean():+.4f} on average and "
               f"{np.abs(errors).max():.4f} at most, and the lead {leads.mean():+.4f} on average and "
               f"{np.abs(leads).max():.4f} at most")
    if abs(start_error - CARRIER_ERROR) > 0.02 or abs(errors.mean()) > 0.02 or np.abs(errors).max() > 0.04:
        raise harness.Failure("codeless PLL did not pull in: " + summary)
    if abs(leads.mean()) > 0.01 or np.abs(leads).max() > 0.02:
        raise harness.Failure("SLL did not pull in: " + summary)
    return f"{len(records)} records, " + summary
