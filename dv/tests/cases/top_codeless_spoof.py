"""Spoofing flags of the codeless monitor: a clean component, then a delayed copy, then none.

The monitored BOC component is clean at first, so no record may carry a flag. From CLEAN_UNTIL a
copy of it 0.08 chip late and 0.8 times as strong is added, as a spoofer or a close echo would, and
the records must show ASYMMETRY. From COPY_UNTIL both are gone while the open-service signal stays,
as when a spoofer sends only the open-service signal, and the records must show POWER_LOW, and
ABSENT on most of them. The alarm is enabled for these flags, so INT_STATUS bit 21 must be clear
while the component is clean and set after the copy appears, and irq[3], with only that bit
enabled, must first rise after the copy appears. Monitoring is passive, and the aiding channel's
loop gains are 0 so that it holds the exact rates of the open-service signal.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (MonitoredComponent, Satellite, code_rate_word, exact_doppler, plain_secondary,  # noqa: E402
                    E5B_CHIP_RATE)
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 8700
CODE_LEN = 52
AID = 30
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_8000
CLEAN_UNTIL = 3300
COPY_UNTIL = 6200
COPY_DELAY = 0.08
ALARM_BIT = 21
FLAG_ABSENT, FLAG_ASYMMETRY, FLAG_POWER_LOW = 1, 2, 4
PRES_THR = 40
ASYM_THR = 36
POWER_MIN = 150


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sat = Satellite(2, (0x0155, 0x2A0F), (0x1234, 0x0ABC), CODE_LEN, exact_doppler(-315000.0), 250, phase=2.1)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    sat.render(case)
    paths = [dict(amplitude=2.0, phase=0.3, until=COPY_UNTIL),
             dict(amplitude=1.6, phase=0.3, delay=COPY_DELAY, start=CLEAN_UNTIL, until=COPY_UNTIL)]
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=paths, seed=13).render(case)
    sec = plain_secondary(case)
    case.profile(0, [0] * 8 + fast_lock_profile()[8:])
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << ALARM_BIT)
    start, frac, phase = sat.aligned_start(450)
    case.start_channel(AID, sat.words(case, start, frac, phase, sec))
    case.monitor(aid=AID, chip_ratio=0x0800, carr_ratio=0x8000, carr_offset=round((0.3 / (2 * math.pi) - 0.25) % 1.0
                                                                                     * 2 ** 32),
                 spacing=round(2 ** 32 / 80), subcarrier=4, sll_tap=2, pres_thr=PRES_THR, asym_thr=ASYM_THR,
                 power_min=POWER_MIN, alarm_mask=FLAG_ABSENT | FLAG_ASYMMETRY | FLAG_POWER_LOW, ctrl=0x0201)
    case.wait(CLEAN_UNTIL - 100)
    case.rv(reg.REG_INT_STATUS)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.wait(CLEAN_UNTIL + 900)
    case.rv(reg.REG_INT_STATUS)
    case.w(reg.REG_INT_STATUS, 1 << ALARM_BIT)
    case.wait(SAMPLES - 100)
    case.rv(reg.REG_INT_STATUS)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))

    case.check("host_log")
    case.check("case", module="top_codeless_spoof", function="check_flags", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)
    case.check("case", module="top_codeless_spoof", function="check_alarm")
    case.check("model")


def phase_of(record):
    """Which part of the run an integration lies in, or None when it straddles a change."""
    begin = record["n_end"] - 290 * record["int_len"]
    if record["n_end"] <= CLEAN_UNTIL + 4:
        return "clean"
    if CLEAN_UNTIL + 4 <= begin and record["n_end"] <= COPY_UNTIL + 4:
        return "copy"
    if COPY_UNTIL + 4 <= begin:
        return "absent"
    return None


def check_flags(directory, check, harness):
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    groups = {"clean": [], "copy": [], "absent": []}
    for record in records[1:]:
        part = phase_of(record)
        if part:
            groups[part].append(record)
    if min(len(g) for g in groups.values()) < 3:
        raise harness.Failure(f"too few records in a part of the run: { {k: len(v) for k, v in groups.items()} }")
    flags = {k: [r["flags"] for r in v] for k, v in groups.items()}
    text = ", ".join(f"{k}: {v}" for k, v in flags.items())
    if any(flags["clean"]):
        raise harness.Failure("a clean record has a flag: " + text)
    if not all(f == FLAG_ASYMMETRY for f in flags["copy"]):
        raise harness.Failure("the delayed copy must raise ASYMMETRY alone: " + text)
    # with the component gone the prompt and the far delays hold noise alone, so their ratio scatters
    # about 1 and an odd record can stay above PRES_THR/32; POWER_LOW must be on every one
    absent = [f for f in flags["absent"] if f & FLAG_ABSENT]
    if not all(f & FLAG_POWER_LOW for f in flags["absent"]) or 2 * len(absent) < len(flags["absent"]):
        raise harness.Failure("the missing component must raise POWER_LOW on every record and ABSENT on most: "
                              + text)
    ratio = {k: np.mean([16 * abs(r["asym"]) / max(r["m_p"], 1) for r in v]) for k, v in groups.items()}
    return (f"flags by part {text}; mean 16*|ASYM|/M_P " + ", ".join(f"{k} {v:.1f}" for k, v in ratio.items())
            + f" against {ASYM_THR}")


def check_alarm(directory, check, harness):
    reads = [e for e in harness.host_log(directory) if e["command"] == "RV" and e["addr"] == 0x0020]
    if len(reads) != 3 or any(e["resp"] != "OKAY" for e in reads):
        raise harness.Failure(f"expected three INT_STATUS reads, found {len(reads)}")
    seen = [(e["data"] >> ALARM_BIT) & 1 for e in reads]
    if seen != [0, 1, 1]:
        raise harness.Failure(f"MONITOR_ALARM (bit {ALARM_BIT}) read {seen} before the copy, after it and at the "
                              f"end, expected [0, 1, 1]")
    # with only MONITOR_ALARM enabled, irq[3] must first rise after the copy appears
    rises = [int(t[0]) for t in harness.read_lines(directory / "irq_log.txt") if int(t[1], 16) >> 3 & 1]
    if not rises or rises[0] < 8 * CLEAN_UNTIL:
        raise harness.Failure(f"irq[3] first high at cycle {rises[0] if rises else None}, expected after cycle "
                              f"{8 * CLEAN_UNTIL}")
    return (f"MONITOR_ALARM clear while clean, set after the copy, and set again after a clear; irq[3] first "
            f"high at cycle {rises[0]}")
