"""Reset in the middle of a blanked pulse, the blanker registers in the first cycle after it, and blanking after it."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402

# A burst on input 0 runs from front-end period 6,000 to 6,800 and the reset comes at sample
# 6,200. The blanker is set up again with a written floor, so the rest of the burst is blanked
# in the new reset period, and the channels restart on the same satellites.
SAMPLES = 14000
CODE_LEN = 255
RESET_AT = 6200
# WAIT s then RESET n puts the new cycle 0 at front-end cycle 8s + 3 + n, a whole sample here
RESET_CYCLES = 29
FLOOR_SHIFT = 8
# Mean power of the noise after the conditioning (2 * (2 * sigma)^2 with sigma 2)
NOISE_POWER = 32


def burst(periods, first, last, seed):
    rng = np.random.default_rng(seed)
    values = np.zeros(periods, np.complex128)
    values[first:last] = 30 * np.exp(2j * np.pi * rng.random(last - first))
    return values


def satellites():
    rng = np.random.default_rng(5)
    sats = []
    for fe_input in (0, 1):
        inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
        sats.append(Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-2000, 2000)), 700,
                              amplitude=0.6, phase=float(rng.uniform(0, 2 * np.pi))))
    return sats


def program(case, sec, earliest, offset, trained):
    reg = case.reg
    for fe_input in (0, 1):
        if trained:
            case.blanker(fe_input, 8.0, 30, 30, FLOOR_SHIFT)
        else:
            # The enable trains for 4 * 2^k periods, so it is made with k = 0 and the real shift and
            # the floor follow, to blank the burst that is still running a few samples later
            case.blanker(fe_input, 8.0, 30, 30, 0, train=False)
            control = (1 << reg.BLANK_EN) | (FLOOR_SHIFT << reg.BLANK_SHIFT_LSB)
            case.w(case.blanker_reg(fe_input, reg.BLANK_CTRL), control)
            case.w(case.blanker_reg(fe_input, reg.BLANK_FLOOR), NOISE_POWER << FLOOR_SHIFT)
    case.profile(0, [0] * 16)
    for number, sat in enumerate(satellites()):
        start, frac, phase = sat.aligned_start(earliest, offset)
        case.start_channel(8 * number + 3, sat.words(case, start, frac, phase, sec))


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    for sat in satellites():
        sat.render(case)
    case.add_interference(0, burst(case.fe_periods, 6000, 6800, 1))
    case.add_interference(1, burst(case.fe_periods, 6150, 6300, 2))
    case.add_interference(0, burst(case.fe_periods, 10500, 10700, 3))
    case.add_interference(1, burst(case.fe_periods, 11000, 11040, 4))

    sec = plain_secondary(case)
    program(case, sec, 1500, 0, True)
    case.wait(RESET_AT)
    case.reset(RESET_CYCLES)
    # first cycle after reset: reset values
    case.r(case.blanker_reg(0, reg.BLANK_COUNT), 0)
    case.r(case.blanker_reg(0, reg.BLANK_CTRL), 0)
    case.r(case.blanker_reg(0, reg.BLANK_FLOOR), 0)
    case.r(case.blanker_reg(1, reg.BLANK_GUARD), 0)
    sec = plain_secondary(case)
    offset = RESET_AT + (3 + RESET_CYCLES) // 8
    program(case, sec, 250, offset, False)
    for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_STATUS):
        case.rv(case.blanker_reg(0, read))
    case.wait(SAMPLES - offset - 300)
    for fe_input in (0, 1):
        for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY_SEQ):
            case.rv(case.blanker_reg(fe_input, read))

    case.check("host_log")
    case.check("dumps", min_dumps=8, min_blanked=600)
    case.check("case", module="top_blank_reset_pulse", function="check_both_periods")


def check_both_periods(directory, check, checks):
    """Both reset periods have dumps, and the first burst is blanked on both sides of the reset."""
    import check_dumps

    expected = check_dumps.replay_of(directory)
    if len(expected.segments) != 2:
        raise checks.Failure(f"{len(expected.segments)} reset periods, expected 2")
    logged = check_dumps.hardware_dumps(directory, expected)
    for segment in range(2):
        if not logged.get((segment, 3)):
            raise checks.Failure(f"channel 3 has no dump in reset period {segment}")
    before = int(expected.segments[0].traces[0].blanker.count[-1])
    # the rest of the burst, front-end periods up to 6,800, reaches the correlators early in the new period
    offset = RESET_AT + (3 + RESET_CYCLES) // 8
    delay = expected.segments[1].samples.count and check_dumps.defs.FE_DELAY
    rest = int(expected.segments[1].samples.blank[0, delay + 20:delay + 6800 - offset].sum())
    if before == 0 or rest < 400:
        raise checks.Failure(f"the model blanks {before} samples of the first burst before the reset and "
                             f"{rest} after it, so the burst does not straddle the reset")
    return f"{before} samples blanked before the reset and {rest} of the same burst after it"
