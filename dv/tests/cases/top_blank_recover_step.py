"""A step up in noise and a FLOOR_SHIFT change without a floor write: the blankers recover by themselves."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402

# Every blanker starts from a written floor that matches the quiet noise, and the first
# enable's training (4 * 2^k periods of quiet noise) keeps it there. The noise on inputs 0, 1
# and 3 steps up by 12 dB at STEP, input 1 with both guards at their largest. The host clears the
# enable of input 3 early in its recovery and sets it again, which starts a new training on the
# loud noise, so input 3 learns the new floor that way and never fills its excess count. Input 2
# keeps its noise but gets a FLOOR_SHIFT of 11 instead of 4 with no new BLANK_FLOOR.
SAMPLES = 15500
CODE_LEN = 255
STEP = 1500
QUIET_SIGMA = 1.0
LOUD_SIGMA = 5.0
# threshold, pre, post, floor shift per input
SETTINGS = ((8.0, 20, 20, 8), (8.0, 127, 255, 8), (8.0, 10, 10, 4), (8.0, 12, 12, 9))
NEW_SHIFT = 11
PAUSE = (STEP + 600, STEP + 640)


def satellites():
    rng = np.random.default_rng(52)
    sats = []
    for fe_input in range(4):
        for index in range(2):
            inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
            sats.append(Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-2000, 2000)),
                                  int(rng.integers(0, 1400)), amplitude=0.8, phase=float(rng.uniform(0, 2 * np.pi))))
    return sats


def quiet_floor(fe_input):
    """Estimate for the mean power of the quiet noise after the conditioning, which doubles each rail."""
    sigma = QUIET_SIGMA if fe_input != 2 else 2.0
    return int(round(2 * (2 * sigma) ** 2 + 2 * 0.8 ** 2 * 4)) << SETTINGS[fe_input][3]


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sats = satellites()
    for sat in sats:
        sat.render(case)
    rng = np.random.default_rng(53)
    periods = case.fe_periods
    for fe_input in (0, 1, 3):
        sigma = np.where(np.arange(periods) < STEP, QUIET_SIGMA, LOUD_SIGMA)
        entry = case.fe[fe_input]
        entry["noise"] = sigma * (rng.normal(0, 1, periods) + 1j * rng.normal(0, 1, periods))
        case.add_interference(fe_input, np.zeros(periods))

    for fe_input, (threshold, pre, post, shift) in enumerate(SETTINGS):
        case.w(case.blanker_reg(fe_input, reg.BLANK_FLOOR), quiet_floor(fe_input))
        case.blanker(fe_input, threshold, pre, post, shift, window=9, train=False)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    for number, sat in enumerate(sats):
        start, frac, phase = sat.aligned_start(800 + 30 * number)
        case.start_channel(8 * sat.fe_input + 2 + number % 2, sat.words(case, start, frac, phase, sec))

    enable = 1 << reg.BLANK_EN
    case.wait(STEP - 200)
    case.w(case.blanker_reg(2, reg.BLANK_CTRL),
           enable | (NEW_SHIFT << reg.BLANK_SHIFT_LSB) | (9 << reg.BLANK_WINDOW_LSB))
    for fe_input in range(4):
        case.rv(case.blanker_reg(fe_input, reg.BLANK_FLOOR))
    case.wait(PAUSE[0])
    case.w(case.blanker_reg(3, reg.BLANK_CTRL), (SETTINGS[3][3] << reg.BLANK_SHIFT_LSB) | (9 << reg.BLANK_WINDOW_LSB))
    case.rv(case.blanker_reg(3, reg.BLANK_FLOOR))
    case.wait(PAUSE[1])
    case.w(case.blanker_reg(3, reg.BLANK_CTRL), enable | (SETTINGS[3][3] << reg.BLANK_SHIFT_LSB)
           | (9 << reg.BLANK_WINDOW_LSB))
    for at in (STEP + 4000, STEP + 8500, STEP + 11000):
        case.wait(at)
        for fe_input in range(4):
            for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR):
                case.rv(case.blanker_reg(fe_input, read))
    case.wait(SAMPLES - 300)
    for fe_input in range(4):
        for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY, reg.BLANK_DUTY_SEQ, reg.BLANK_CTRL):
            case.rv(case.blanker_reg(fe_input, read))

    case.check("host_log")
    case.check("dumps", min_dumps=8 * 5, min_blanked=4 * 2 * 1500)
    case.check("case", module="top_blank_recover_step", function="check_recovery")


def check_recovery(directory, check, checks):
    """In the model inputs 0 to 2 fill their excess count after the change, input 3 trains again
    instead, and inputs 0, 2 and 3 are clear again by the end with an estimate near the new floor."""
    import check_dumps
    from jndmodel import defs

    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    run_max = defs.BLANK_RUN_MAX
    delay = defs.FE_DELAY
    notes = []
    for fe_input, (_, _, _, shift) in enumerate(SETTINGS):
        trace = segment.traces[fe_input].blanker
        flags = segment.samples.blank[fe_input]
        before = float(flags[delay + 500:delay + STEP - 300].mean())
        after = trace.excess[STEP - 300:]
        # the largest guards blank a good part of the quiet noise as well
        if before > (0.5 if fe_input == 1 else 0.05) or (after.max() != run_max) != (fe_input == 3):
            raise checks.Failure(f"input {fe_input}: the model blanks {100 * before:.1f}% before the change and its "
                                 f"excess count peaks at {after.max()} after it")
        if fe_input == 3:
            # the enable of PAUSE[1] takes effect two samples later and trains for 4 * 2^k periods
            training = np.flatnonzero(trace.training[PAUSE[1]:PAUSE[1] + 100 + (4 << shift)])
            if len(training) < (4 << shift) - 1:
                raise checks.Failure(f"input 3: {len(training)} training periods after the second enable")
        if fe_input == 1:
            notes.append(f"input 1 at the largest guards blanks {100 * flags[-3000:].mean():.0f}% at the end")
            continue
        shift = NEW_SHIFT if fe_input == 2 else shift
        tail = slice(SAMPLES - 2000, SAMPLES - 200)
        late = float(flags[tail].mean())
        power = segment.samples.i[fe_input, tail] ** 2 + segment.samples.q[fe_input, tail] ** 2
        ratio = trace.floor[-1] / (1 << shift) / float(power[~flags[tail]].mean())
        # with k = 11 the estimate is still on its way up at the end
        if late > 0.05 or not 0.5 < ratio < 1.3:
            raise checks.Failure(f"input {fe_input}: the model still blanks {100 * late:.1f}% at the end, with an "
                                 f"estimate {ratio:.2f} times the mean power")
        notes.append(f"input {fe_input} recovered, estimate {ratio:.2f} of the floor")
    return ", ".join(notes)
