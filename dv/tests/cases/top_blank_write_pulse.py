"""Blanker register writes while a pulse is being blanked, and the saturation event of the blanked count."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402

# In the middle of the first burst the host shortens the guards of input 0, clears the enable
# of input 1, raises the threshold of input 2 to its largest value and replaces the floor of
# input 3, whose count starts just below its limit so that the burst saturates it.
SAMPLES = 12000
CODE_LEN = 255
FLOOR_SHIFT = 8
BURSTS = ((4000, 4600), (8000, 8300))
COUNT_START = (1 << 32) - 200


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    rng = np.random.default_rng(8)
    sats = []
    for fe_input in range(4):
        inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
        sat = Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-2000, 2000)), 400,
                        amplitude=0.6, phase=float(rng.uniform(0, 2 * np.pi)))
        sat.render(case)
        sats.append(sat)
        for first, last in BURSTS:
            values = np.zeros(case.fe_periods, np.complex128)
            values[first:last] = 30 * np.exp(2j * np.pi * rng.random(last - first))
            case.add_interference(fe_input, values)

    for fe_input in range(4):
        case.blanker(fe_input, 8.0, 60, 120, FLOOR_SHIFT)
    case.w(case.blanker_reg(3, reg.BLANK_COUNT), COUNT_START)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_BLANK_SATURATION)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    for fe_input, sat in enumerate(sats):
        start, frac, phase = sat.aligned_start(1500)
        case.start_channel(8 * fe_input + 5, sat.words(case, start, frac, phase, sec))

    # mid-burst writes, the burst reaching the blanker two periods after its strobe period
    case.wait(BURSTS[0][0] + 250)
    case.w(case.blanker_reg(0, reg.BLANK_GUARD), 0)
    case.w(case.blanker_reg(1, reg.BLANK_CTRL), 0)
    case.w(case.blanker_reg(2, reg.BLANK_THRESHOLD), reg.BLANK_THRESHOLD_MASK)
    case.w(case.blanker_reg(3, reg.BLANK_FLOOR), 40 << FLOOR_SHIFT)
    for fe_input in range(4):
        case.rv(case.blanker_reg(fe_input, reg.BLANK_COUNT))
        case.rv(case.blanker_reg(fe_input, reg.BLANK_FLOOR))
    case.rv(reg.REG_INT_STATUS)
    case.wait(BURSTS[0][1] + 400)
    for fe_input in range(4):
        case.rv(case.blanker_reg(fe_input, reg.BLANK_COUNT))
    case.rv(reg.REG_INT_STATUS)
    # the second burst meets the settings as rewritten, and input 1 stays off
    case.wait(BURSTS[1][0] + 100)
    case.w(case.blanker_reg(3, reg.BLANK_COUNT), 5)
    case.wait(SAMPLES - 300)
    for fe_input in range(4):
        for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_CTRL, reg.BLANK_THRESHOLD, reg.BLANK_GUARD):
            case.rv(case.blanker_reg(fe_input, read))
    case.rv(reg.REG_INT_STATUS)

    case.check("host_log")
    case.check("dumps", min_dumps=4 * 5, min_blanked=1500)
    case.check("irq", line=3, high=True)
    case.check("case", module="top_blank_write_pulse", function="check_writes")


def check_writes(directory, check, checks):
    """The model saw each write land inside its burst's window, and the count saturate once."""
    import check_dumps

    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    delay = check_dumps.defs.FE_DELAY
    flags = segment.samples.blank
    first, last = BURSTS[0]
    # input 0: the window of the first burst survives the guard write, input 1 keeps its marked window
    for fe_input in (0, 1, 2, 3):
        inside = flags[fe_input, delay + first:delay + last].mean()
        if inside < 0.3:
            raise checks.Failure(f"input {fe_input}: the model blanks {100 * inside:.0f}% of the first burst, "
                                 "so the write did not land during a blanked pulse")
    second = BURSTS[1]
    if flags[1, delay + second[0]:delay + second[1]].any():
        raise checks.Failure("input 1 blanks the second burst although its blanker was switched off")
    events = segment.traces[3].blanker.saturation_events
    if len(events) != 1:
        raise checks.Failure(f"the model raises {len(events)} saturation events on input 3, expected 1")
    return f"writes landed inside the first burst, saturation at period {events[0]}"
