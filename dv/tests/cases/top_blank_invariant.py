"""Every sample enters each active accumulator once or is flagged blanked, with blanking busy on every input."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, plain_secondary  # noqa: E402

# Pulse trains at 10% duty on all four inputs with their own blanker settings, strobe faults on
# input 3, settings rewritten during the run, and channels in both stages on every input.
SAMPLES = 24000
CODE_LEN = 255
# threshold, pre, post, floor shift per input
SETTINGS = ((8.0, 20, 40, 8), (5.0, 127, 0, 6), (10.0, 0, 255, 9), (6.0, 64, 64, 10))


def pulse_train(periods, duty, seed, width=(20, 300)):
    rng = np.random.default_rng(seed)
    values = np.zeros(periods, np.complex128)
    at = 1500
    while at < periods:
        length = int(rng.integers(*width))
        values[at:at + length] = rng.uniform(10, 40) * np.exp(2j * np.pi * rng.random(length))
        at += int(length / duty * rng.uniform(0.5, 1.5))
    return values


def build(case):
    d = case.defs
    case.noise(SAMPLES + 64)
    rng = np.random.default_rng(33)
    sats = []
    for fe_input in range(4):
        for index in range(3):
            inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
            sat = Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-3000, 3000)),
                            int(rng.integers(0, 1400)), amplitude=0.5, phase=float(rng.uniform(0, 2 * np.pi)))
            sat.render(case)
            sats.append(sat)
        case.add_interference(fe_input, pulse_train(case.fe_periods, 0.10, 90 + fe_input))
    # strobe faults on input 3: misses inside and outside pulses, doubles
    for period in list(range(3000, 24000, 613)) + list(range(5000, 5040)):
        case.missing(3, period)
    for period in range(4000, 24000, 997):
        case.double(3, period, 7, -8)

    for fe_input, (threshold, pre, post, shift) in enumerate(SETTINGS):
        case.blanker(fe_input, threshold, pre, post, shift, window=10)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    long_stage = (1 << d.WARM_EN) | (1 << d.WARM_LONG)
    for number, sat in enumerate(sats):
        start, frac, phase = sat.aligned_start(1800 + 40 * number)
        warm = long_stage if number % 3 == 2 else 0
        words = sat.words(case, start, frac, phase, sec, pilot_len=3 + number % 2, data_len=2, warm=warm)
        case.start_channel(8 * (number % 8) + number // 8, words)

    reg = case.reg
    # settings changed while pulses keep coming
    for at, fe_input, offset, value in ((9000, 0, reg.BLANK_GUARD, 5 | (200 << 16)),
                                        (11000, 1, reg.BLANK_THRESHOLD, 0x0A0),
                                        (13000, 2, reg.BLANK_CTRL, 1 | (8 << 4) | (10 << 8)),
                                        (15000, 3, reg.BLANK_GUARD, 127 | (255 << 16))):
        case.wait(at)
        case.w(case.blanker_reg(fe_input, offset), value)
        for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_STATUS):
            case.rv(case.blanker_reg(fe_input, read))
    case.wait(SAMPLES - 300)
    for fe_input in range(4):
        for read in (reg.BLANK_COUNT, reg.BLANK_DUTY, reg.BLANK_DUTY_SEQ):
            case.rv(case.blanker_reg(fe_input, read))

    case.check("host_log")
    case.check("dumps", min_dumps=150, min_blanked=5000)
    case.check("case", module="top_blank_invariant", function="check_counts")


def check_counts(directory, check, checks):
    """Per channel, the logged blanked counts add up to the samples the chain flagged while it integrated."""
    import check_dumps

    expected = check_dumps.replay_of(directory)
    logged = check_dumps.hardware_dumps(directory, expected)
    segment = expected.segments[0]
    checked = 0
    for channel, result in segment.channels.items():
        if not result.accepted:
            continue
        start = result.accepted[0].words[21]
        fe_input = result.accepted[0].words[0] & 3
        dumps = [d for d in logged.get((0, channel), []) if d.pilot_done]
        if not dumps:
            raise checks.Failure(f"channel {channel} logged no pilot dump")
        flagged = int(segment.samples.blank[fe_input, start:dumps[-1].sample].sum())
        counted = sum(d.blank_count for d in dumps)
        if counted != flagged:
            raise checks.Failure(f"channel {channel}: pilot dumps count {counted} blanked samples, the chain flagged "
                                 f"{flagged} from sample {start} to {dumps[-1].sample}")
        for dump in dumps:
            length = dump.sample - start
            if dump.blank_count > length:
                raise checks.Failure(f"channel {channel}: dump at {dump.sample} counts {dump.blank_count} blanked "
                                     f"samples in an integration of at most {length}")
            start = dump.sample
        checked += 1
    return f"{checked} channels: blanked counts add up to the flagged samples"
