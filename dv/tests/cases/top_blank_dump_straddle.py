"""Blanking windows straddling dumps: the blanked counts split between the two integrations as the model says."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, code_rate_word, first_dump_sample, plain_secondary  # noqa: E402

# Each input has a burst that clips the ADC, centred on the first dump of one channel, and a
# second channel that sees the same burst inside one integration. The inputs differ in guards.
SAMPLES = 9000
CODE_LEN = 255
BURST = 60
GUARDS = ((20, 40), (127, 0), (0, 255), (64, 64))


def plan():
    """(channel, Satellite, start, frac, phase, straddled) per channel."""
    rng = np.random.default_rng(17)
    channels = []
    for fe_input in range(4):
        inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
        sat = Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-2000, 2000)), 300 + 97 * fe_input,
                        amplitude=0.6, phase=float(rng.uniform(0, 2 * np.pi)))
        start, frac, phase = sat.aligned_start(2500 + 50 * fe_input)
        channels.append((8 * fe_input, sat, start, frac, phase, True))
        channels.append((8 * fe_input + 1, sat, start + 500, frac, phase, False))
    return channels


def build(case):
    case.noise(SAMPLES + 64)
    channels = plan()
    sec = plain_secondary(case)
    rate = channels[0][1].rate
    for channel, sat, start, frac, phase, straddled in channels:
        if straddled:
            sat.render(case)
            dump = first_dump_sample(start, CODE_LEN, code_rate_word(rate), frac)
            # front-end period j reaches the correlators as sample j + FE_DELAY
            centre = dump - case.defs.FE_DELAY
            burst = np.zeros(case.fe_periods, np.complex128)
            rng = np.random.default_rng(channel)
            burst[centre - BURST // 2:centre + BURST // 2] = 30 * np.exp(2j * np.pi * rng.random(BURST))
            case.add_interference(sat.fe_input, burst)
    for fe_input, (pre, post) in enumerate(GUARDS):
        case.blanker(fe_input, 8.0, pre, post, 8)
    case.profile(0, [0] * 16)
    for channel, sat, start, frac, phase, _ in channels:
        case.start_channel(channel, sat.words(case, start, frac, phase, sec))
    case.wait(SAMPLES - 200)
    for fe_input in range(4):
        case.rv(case.blanker_reg(fe_input, case.reg.BLANK_COUNT))

    case.check("host_log")
    case.check("dumps", min_dumps=8 * 3, min_blanked=4 * BURST)
    case.check("case", module="top_blank_dump_straddle", function="check_straddle")


def check_straddle(directory, check, checks):
    """The model splits each straddling window, and the logged dumps carry the same split."""
    import check_dumps

    expected = check_dumps.replay_of(directory)
    logged = check_dumps.hardware_dumps(directory, expected)
    segment = expected.segments[0]
    starts = {channel: start for channel, _, start, _, _, _ in plan()}
    notes = []
    for fe_input in range(4):
        channel = 8 * fe_input
        dumps = [d for d in segment.channels[channel].dumps if d.pilot_done]
        seen = logged.get((0, channel), [])
        split = [(d.sample, d.blank_count) for d in dumps[:2]]
        if len(dumps) < 2 or not (dumps[0].blank_count and dumps[1].blank_count):
            raise checks.Failure(f"channel {channel}: the model does not split the window across its first dump "
                                 f"({split}), so the case tests nothing")
        # the two counts add up to the window, taken from the chain's own flags
        flags = segment.samples.blank[fe_input]
        window = int(flags[starts[channel]:dumps[1].sample].sum())
        if dumps[0].blank_count + dumps[1].blank_count != window:
            raise checks.Failure(f"channel {channel}: model counts {split} do not add up to the {window} blanked samples")
        if [(d.sample, d.blank_count) for d in seen[:2]] != split:
            raise checks.Failure(f"channel {channel}: logged counts {[(d.sample, d.blank_count) for d in seen[:2]]}, "
                                 f"model {split}")
        notes.append(f"{split[0][1]}+{split[1][1]}")
    return "windows split as " + ", ".join(notes)
