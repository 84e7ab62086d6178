"""The codeless monitor on input 4: first through OWN_INPUT while aided by a channel on input 0, then aided by a channel on input 4.

A satellite's open-service signal is on input 0 and, at another carrier phase, on input 4, and
the monitored component (a random code the receiver does not know, a BOC-like subcarrier) is on
input 4 only. Channel 3 tracks input 0 and channel 6 input 4, both holding the exact rates of the
signal (loop gains 0). The first run takes channel 3's timing and input 4's samples through
OWN_INPUT with AID_INPUT 4. In that run a MON_AID write with OWN_INPUT set and AID_INPUT 6 must be
refused: SLVERR, MON_AID unchanged, MON_REFUSED_COUNT 1 and the run going on without a break or a
restart. The second run is aided by channel 6 with OWN_INPUT clear, written with AID_INPUT 7,
which is then no select and is accepted. The records must match the model, and from the stimulus
both runs must see the component's peak at the prompt, which input 0 does not carry.
"""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import MonitoredComponent, Satellite, code_rate_word, exact_doppler, plain_secondary, E5B_CHIP_RATE  # noqa: E402,E501
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 6400
CODE_LEN = 52
OS_INPUT = 0
MONITORED_INPUT = 4
FIRST = 3
SECOND = 6
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_8000
PATH_PHASE = -0.9
INPUT4_PHASE = 1.3
REFUSE = 1900
SWITCH = 3300
OWN = 1 << 12


def satellites():
    sat = Satellite(OS_INPUT, (0x0321, 0x1ABC), (0x0F20, 0x2222), CODE_LEN, exact_doppler(153000.0), 140, phase=0.7)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    copy = Satellite(MONITORED_INPUT, (0x0321, 0x1ABC), (0x0F20, 0x2222), CODE_LEN, sat.doppler, 140,
                     phase=0.7 + INPUT4_PHASE, amplitude=0.8)
    copy.rate = sat.rate
    return sat, copy


def carrier_offset(component_phase, channel_phase):
    """CARR_OFFSET of a component at a phase (radians) against a channel whose pilot is on Q of its own phase."""
    return round(((component_phase - channel_phase) / (2 * math.pi) - 0.25) % 1.0 * 2 ** 32)


def aid_value(channel, fe_input, own):
    return channel | (fe_input << 8) | (OWN if own else 0)


def build(case):
    reg = case.reg
    case.build("default", engines=1)
    case.noise(SAMPLES + 64)
    sat, copy = satellites()
    sat.render(case)
    copy.render(case)
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=PATH_PHASE)], seed=23,
                       fe_input=MONITORED_INPUT).render(case)
    sec = plain_secondary(case)
    case.profile(0, [0] * 8 + fast_lock_profile()[8:])
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    for channel, source in ((FIRST, sat), (SECOND, copy)):
        start, frac, phase = source.aligned_start(450)
        case.start_channel(channel, source.words(case, start, frac, phase, sec))

    # First run: channel 3's timing, input 4's samples
    first_aid = aid_value(FIRST, MONITORED_INPUT, True)
    case.monitor(aid=first_aid, chip_ratio=0x0800, carr_ratio=0x8000,
                 carr_offset=carrier_offset(sat.phase + PATH_PHASE, sat.phase), spacing=round(2 ** 32 / 80),
                 subcarrier=4, ctrl=0x0101)
    case.r(case.monitor_reg(reg.MON_AID), first_aid)

    # A select of an absent input is refused and leaves the run alone
    case.wait(REFUSE)
    case.we(case.monitor_reg(reg.MON_AID), aid_value(FIRST, 6, True))
    case.r(case.monitor_reg(reg.MON_AID), first_aid)
    case.r(case.monitor_reg(reg.MON_REFUSED_COUNT), 1)
    case.r(case.monitor_reg(reg.MON_STATUS), 1, 3)
    case.r(case.monitor_reg(reg.MON_BREAK_COUNT), 0)

    # Second run: channel 6 on input 4, OWN_INPUT clear, so AID_INPUT 7 is no select
    case.wait(SWITCH)
    case.w(case.monitor_reg(reg.MON_CARR_OFFSET), carrier_offset(sat.phase + PATH_PHASE, copy.phase))
    second_aid = aid_value(SECOND, 7, False)
    case.w(case.monitor_reg(reg.MON_AID), second_aid)
    case.r(case.monitor_reg(reg.MON_AID), second_aid)
    case.wait(SAMPLES - 100)
    case.r(case.monitor_reg(reg.MON_REFUSED_COUNT), 1)
    case.r(case.monitor_reg(reg.MON_BREAK_COUNT), 0)
    case.r(case.monitor_reg(reg.MON_STATUS), 1, 3)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    case.r(reg.REG_REFUSED_COUNT, 0)

    case.check("host_log")
    case.check("case", module="top_codeless_input4", function="check_runs", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE, epoch_samples=CODE_LEN / sat.rate)
    case.check("dumps", min_dumps=8)
    case.check("model")


def check_runs(directory, check, harness):
    """Two runs, on channels 3 and 6; the refused write breaks nothing; both runs see the peak."""
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    runs = [(r["channel"], r["n_end"]) for r in records if r["first"]]
    text = f"{len(records)} records, runs (channel, first record's end) {runs}"
    if [channel for channel, _ in runs] != [FIRST, SECOND]:
        raise harness.Failure("expected one run on channel 3 and then one on channel 6: " + text)

    refused = [e for e in harness.host_log(directory) if e["command"] == "WE" and e["addr"] == 0x0904]
    if len(refused) != 1 or refused[0]["resp"] != "SLVERR":
        raise harness.Failure("the MON_AID write of an absent input was not answered SLVERR once")
    # a restart would act before sample m + 2, with m the sample before the response's cycle
    acting = (refused[0]["cycle"] - 1) // 8 + 2
    first_run = [r["n_end"] for r in records if r["channel"] == FIRST]
    before = [n for n in first_run if n < acting]
    after = [n for n in first_run if n >= acting]
    if len(before) < 2 or not after:
        raise harness.Failure(f"the first run does not span the refused write at sample {acting}: {first_run}")
    steps = [b - a for a, b in zip(first_run, first_run[1:])]
    if any(abs(step - check["epoch_samples"]) > 1 for step in steps):
        raise harness.Failure(f"the first run's records are not one aiding epoch apart: ends {first_run}")

    def magnitude(record, delay):
        return math.hypot(record["sr"][delay], record["si"][delay])

    for record in records:
        prompt = magnitude(record, 10)
        outer = max(magnitude(record, 0), magnitude(record, 20))
        if prompt < 1.4 * outer:
            raise harness.Failure(f"record ending on {record['n_end']} (channel {record['channel']}): prompt "
                                  f"{prompt:.3g} not 1.4 times the outer delays ({outer:.3g}), so it does not "
                                  "see the component on input 4")
    return text + f", {len(before)} records before the refused write and {len(after)} after it in the first run"
