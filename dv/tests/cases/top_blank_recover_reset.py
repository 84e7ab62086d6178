"""Blankers enabled from reset with no floor written: blanking stops by itself through the excess count."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402

# Inputs 0 to 2 enable their blankers in the first writes after reset, without TRAIN and without
# a BLANK_FLOOR write. Input 1 has strobes missing while it is blanked (some inside its post-guard,
# some not) and input 2 a large threshold. Input 3 is trained with TRAIN as well, and must never
# fill its excess count.
SAMPLES = 13500
CODE_LEN = 255
# threshold, pre, post, floor shift per input
SETTINGS = ((8.0, 20, 20, 8), (8.0, 0, 3, 9), (20.0, 127, 255, 6), (8.0, 20, 20, 8))
# Inputs 0 to 2 stay silent through the training that their enable starts (4 * 2^k periods) and a
# little more. Zeros never cross and leave the estimate at 0, so once the training ends every sample
# crosses and only the recovery stops the blanking. Input 3 is silent for a short while only.
QUIET = [(4 << shift) + 100 for _, _, _, shift in SETTINGS[:3]] + [300]
MISSING = [QUIET[1] + n for n in list(range(300, 2100, 97)) + list(range(1200, 1212))]
READ_AT = (1200, 4000, 8000, 9000, 10000)


def satellites():
    rng = np.random.default_rng(41)
    sats = []
    for fe_input in range(4):
        for index in range(2):
            inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
            sats.append(Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-2000, 2000)),
                                  int(rng.integers(0, 1400)), amplitude=0.6, phase=float(rng.uniform(0, 2 * np.pi))))
    return sats


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sats = satellites()
    for sat in sats:
        sat.render(case)
    for period in MISSING:
        case.missing(1, period)
    for entry, quiet in zip(case.fe, QUIET):
        entry["i"][:quiet] = 0
        entry["q"][:quiet] = 0

    for fe_input, (threshold, pre, post, shift) in enumerate(SETTINGS):
        case.blanker(fe_input, threshold, pre, post, shift, window=10, train=fe_input == 3)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    for number, sat in enumerate(sats):
        start, frac, phase = sat.aligned_start(700 + 30 * number)
        case.start_channel(8 * sat.fe_input + number % 2, sat.words(case, start, frac, phase, sec))
    for at in READ_AT:
        case.wait(at)
        for fe_input in range(4):
            for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR):
                case.rv(case.blanker_reg(fe_input, read))
    case.wait(SAMPLES - 300)
    for fe_input in range(4):
        for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY, reg.BLANK_DUTY_SEQ, reg.BLANK_STATUS):
            case.rv(case.blanker_reg(fe_input, read))

    case.check("host_log")
    case.check("dumps", min_dumps=8 * 5, min_blanked=3 * 2 * 1000)
    case.check("case", module="top_blank_recover_reset", function="check_recovery")


def check_recovery(directory, check, checks):
    """In the model, inputs 0 to 2 blank at least a full excess count from the start and then stop by
    themselves with the estimate near the noise floor, and input 3 never fills its count."""
    import check_dumps
    from jndmodel import defs

    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    run_max = defs.BLANK_RUN_MAX
    notes = []
    for fe_input, (_, _, _, shift) in enumerate(SETTINGS):
        trace = segment.traces[fe_input].blanker
        flags = segment.samples.blank[fe_input]
        late = float(flags[SAMPLES - 1700:SAMPLES - 200].mean())
        mean_power = trace.floor[-1] / (1 << shift)
        if fe_input == 3:
            if trace.excess.max() >= run_max:
                raise checks.Failure("input 3 is trained and still fills its excess count")
            notes.append(f"input 3 excess count at most {trace.excess.max()}")
            continue
        first = int(np.argmax(~flags[QUIET[fe_input] + defs.FE_DELAY:]))
        if trace.excess.max() != run_max or first < run_max:
            raise checks.Failure(f"input {fe_input}: the model's excess count peaks at {trace.excess.max()} and "
                                 f"blanking ends after {first} samples, so the recovery is not exercised")
        if late > 0.05 or not 20 < mean_power < 45:
            raise checks.Failure(f"input {fe_input}: the model still blanks {100 * late:.1f}% late in the run with "
                                 f"a mean power estimate of {mean_power:.1f}")
        notes.append(f"input {fe_input} clear after {first} samples")
    return ", ".join(notes)
