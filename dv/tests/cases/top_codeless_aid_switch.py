"""The aiding channel changed by a MON_AID write: to an idle channel, to a channel the build does not have, and back.

MON_AID is a run setting, so each write abandons the run before sample m + 2 and the monitor
waits for the new channel. A write is no break: MON_BREAK_COUNT must stay 0. The first write is
answered so that m + 2 is the sample that would end an integration, which must then give no record
(the collision table of the specification). The idle channel is started later and the run begins
on its start sample, a channel past the engines of this build has no tap and keeps the monitor
waiting, and the last write brings back the first channel. Both channels hold the exact rates of
the open-service signal (loop gains 0), so their epochs fall where the stimulus puts them. The
reduced build with one engine (channels 0 to 7) keeps the run short.
"""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (MonitoredComponent, Satellite, code_rate_word, exact_doppler, plain_secondary,  # noqa: E402
                    E5B_CHIP_RATE)
from top_e5b_track import fast_lock_profile  # noqa: E402
from top_codeless_events import epoch_after  # noqa: E402

SAMPLES = 6000
CODE_LEN = 52
FIRST = 3
SECOND = 5
NO_TAP = 9
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_8000
TO_IDLE = 1700
SECOND_START = 2500
TO_ABSENT = 3700
BACK = 4600


def build(case):
    reg = case.reg
    case.build("default", engines=1)
    case.noise(SAMPLES + 64)
    sat = Satellite(1, (0x0321, 0x1ABC), (0x0F20, 0x2222), CODE_LEN, exact_doppler(153000.0), 140, phase=0.7)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    sat.render(case)
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=-0.9)], seed=17).render(case)
    sec = plain_secondary(case)
    case.profile(0, [0] * 8 + fast_lock_profile()[8:])
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    start, frac, phase = sat.aligned_start(450)
    case.start_channel(FIRST, sat.words(case, start, frac, phase, sec))
    case.monitor(aid=FIRST, chip_ratio=0x0800, carr_ratio=0x8000,
                 carr_offset=round((-0.9 / (2 * math.pi) - 0.25) % 1.0 * 2 ** 32), spacing=round(2 ** 32 / 80),
                 subcarrier=4, ctrl=0x0101)

    # the write is answered about nine cycles after the WAIT sample begins, so the monitor's m is the
    # sample after it and m + 2 the open-service epoch; the check below makes sure of that
    case.wait(epoch_after(sat, TO_IDLE) - 3)
    case.w(case.monitor_reg(reg.MON_AID), SECOND)
    case.wait(TO_IDLE + 300)
    case.r(case.monitor_reg(reg.MON_STATUS), 1 << reg.MON_STATUS_WAITING, 3)
    case.r(case.monitor_reg(reg.MON_BREAK_COUNT), 0)

    case.wait(SECOND_START - 150)
    start, frac, phase = sat.aligned_start(SECOND_START)
    case.start_channel(SECOND, sat.words(case, start, frac, phase, sec))

    case.wait(TO_ABSENT)
    case.w(case.monitor_reg(reg.MON_AID), NO_TAP)
    case.wait(TO_ABSENT + 600)
    case.r(case.monitor_reg(reg.MON_STATUS), 1 << reg.MON_STATUS_WAITING, 3)
    case.r(case.monitor_reg(reg.MON_BREAK_COUNT), 0)

    case.wait(BACK)
    case.w(case.monitor_reg(reg.MON_AID), FIRST)
    case.wait(SAMPLES - 100)
    case.r(case.monitor_reg(reg.MON_BREAK_COUNT), 0)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))

    case.check("host_log")
    case.check("case", module="top_codeless_aid_switch", function="check_runs", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)
    case.check("model")


def check_runs(directory, check, harness):
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    runs = [(r["channel"], r["n_end"]) for r in records if r["first"]]
    text = f"{len(records)} records, runs (channel, first record's end) {runs}"

    # the first MON_AID write must abandon the run on the sample that would end its integration
    write = [e for e in harness.host_log(directory) if e["command"] == "W" and e["addr"] == 0x0904][1]
    abort = (write["cycle"] - 1) // 8 + 2
    first_run = [r["n_end"] for r in records if r["channel"] == FIRST and r["n_end"] < abort]
    if len(first_run) < 2 or abort - first_run[-1] != first_run[-1] - first_run[-2]:
        raise harness.Failure(f"the first switch takes effect on sample {abort}, not on the integration end "
                              f"after {first_run[-2:]}, so the case no longer tests that collision")
    if [channel for channel, _ in runs] != [FIRST, SECOND, FIRST]:
        raise harness.Failure("expected runs on the first channel, the second and the first again: " + text)
    if any(TO_ABSENT + 2 < r["n_end"] < BACK + 2 for r in records):
        raise harness.Failure("a record ends while the monitor waits for a channel without a tap: " + text)
    if any(TO_IDLE + 2 < r["n_end"] < SECOND_START for r in records):
        raise harness.Failure("a record ends while the second channel is idle: " + text)
    return text
