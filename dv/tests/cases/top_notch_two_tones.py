"""Two tones in the two sections of one notch over 1.8 ms, with a satellite under them."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import Satellite, plain_secondary, tone, tone_channel_words  # noqa: E402
from jndmodel.notch import freq_word  # noqa: E402

# The tones and noise of top_dme_snr on input 3, where the conditioning doubles them to
# interference-to-noise ratios of 16.2 and 13.3 dB. From estimates of 0 the two sections take
# more than 2 ms to share out the tones, so we start them at +1 and -1 MHz. Section 0 then
# walks 6.5 MHz to the stronger tone and section 1 3 MHz to the weaker, which the model has
# within 20 kHz by about sample 36,000. Convergence is judged on the frequency registers from
# BOUND on. Suppression follows the specification's rule, the correlation with each tone over
# samples BOUND to twice BOUND, against the same correlation that the model computes with the
# notch left off.
SAMPLES = 101_500
FE_INPUT = 3
TONES = ((4.9, 7.5e6), (3.5, -4.0e6))
STARTS_HZ = (1.0e6, -1.0e6)
NOISE_SIGMA = 0.45
BOUND = 50_000
TOLERANCE_HZ = 20e3
SUPPRESSION = 20.0
READ_EVERY = 2500
TONE_CHANNELS = (0, 1)
SATELLITE_CHANNEL = 2
CODE_LEN = 1023
FIRST_START = 2000


def satellite():
    rng = np.random.default_rng(53)
    inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
    return Satellite(FE_INPUT, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-3000, 3000)),
                     int(rng.integers(0, 5000)), amplitude=0.3, phase=float(rng.uniform(0, 2 * np.pi)))


def build(case):
    d = case.defs
    periods = SAMPLES + 64
    case.noise(periods)

    # tones in their own noise
    rng = np.random.default_rng(72)
    entry = case.fe[FE_INPUT]
    entry["noise"] = NOISE_SIGMA * (rng.normal(0, 1, periods) + 1j * rng.normal(0, 1, periods))
    entry["signal"] = np.zeros(periods, np.complex128)
    for amplitude, hz in TONES:
        case.add_interference(FE_INPUT, tone(periods, amplitude, hz, float(rng.uniform(0, 2 * np.pi)))[0])
    sat = satellite()
    sat.render(case)

    reg = case.reg
    for section, hz in enumerate(STARTS_HZ):
        case.notch(FE_INPUT, section, freq=freq_word(hz))
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)

    # the notch output of front-end period j is correlator sample j + FE_DELAY
    for channel, (_, hz) in zip(TONE_CHANNELS, TONES):
        case.start_channel(channel, tone_channel_words(case, FE_INPUT, hz, BOUND + d.FE_DELAY, BOUND, sec))
    start, frac, phase = sat.aligned_start(FIRST_START + d.FE_DELAY)
    case.start_channel(SATELLITE_CHANNEL, sat.words(case, start, frac, phase, sec))

    for at in range(READ_EVERY, SAMPLES - 500, READ_EVERY):
        case.wait(at)
        for section in range(2):
            case.rv(case.notch_reg(FE_INPUT, reg.NOTCH0_FREQ + reg.NOTCH_SECTION_STRIDE * section))

    case.check("host_log")
    case.check("dumps", min_dumps=len(TONE_CHANNELS) + 15)
    case.check("case", module="top_notch_two_tones", function="check_two_tones")


def check_two_tones(directory, check, checks):
    import check_dumps
    from jndmodel import regs
    from jndmodel.notch import freq_hz

    defs = check_dumps.defs
    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    enabled = min(w.period for w in segment.host.notch_writes[FE_INPUT] if not w.freq)

    # frequency reads in pairs
    base = regs.NOTCH_WINDOW + regs.NOTCH_STRIDE * FE_INPUT
    reads = {}
    for entry in checks.host_log(directory):
        if entry["command"] == "RV" and entry["addr"] - base in (regs.NOTCH0_FREQ, regs.NOTCH1_FREQ):
            if entry["resp"] != "OKAY":
                raise checks.Failure(f"read of {entry['addr']:#06x} answered {entry['resp']}")
            reads.setdefault(entry["sample"] // READ_EVERY, []).append((entry["sample"], freq_hz(entry["data"])))
    pairs = [pair for pair in reads.values() if len(pair) == 2]
    if len(pairs) < SAMPLES // READ_EVERY - 2:
        raise checks.Failure(f"only {len(pairs)} pairs of frequency reads")

    # convergence
    converged = 0
    worst = 0.0
    for pair in pairs:
        errors = [min(abs(estimate - hz) for _, estimate in pair) for _, hz in TONES]
        if max(errors) > TOLERANCE_HZ:
            converged = pair[0][0] + READ_EVERY
        if pair[0][0] >= enabled + BOUND:
            worst = max(worst, max(errors))
    late = [pair for pair in pairs if pair[0][0] >= enabled + BOUND]
    if len(late) < (SAMPLES - BOUND) // READ_EVERY - 2:
        raise checks.Failure(f"only {len(late)} pairs of frequency reads after the bound")
    print(f"both tones within {TOLERANCE_HZ / 1e3:.0f} kHz of a section from sample {converged - enabled} after "
          f"the enable, worst {worst / 1e3:.1f} kHz after {BOUND}")
    problems = []
    if converged > enabled + BOUND:
        last = [f"{estimate / 1e6:.4f}" for _, estimate in pairs[-1]]
        settled = f"until sample {converged - enabled}" if converged <= pairs[-1][0][0] else "to the end"
        problems.append(f"the estimates leave {TOLERANCE_HZ / 1e3:.0f} kHz of a tone {settled} after the enable, "
                        f"bound {BOUND} (last read {', '.join(last)} MHz)")

    # suppression
    logged = check_dumps.hardware_dumps(directory, expected)
    plain = check_dumps.without_notches(directory, expected, list(TONE_CHANNELS))
    figures = []
    for channel, (_, hz) in zip(TONE_CHANNELS, TONES):
        seen = [r for r in logged.get((0, channel), []) if r.pilot_done]
        if not seen or not plain[channel]:
            raise checks.Failure(f"channel {channel} has no dump over the suppression window")
        after = abs(complex(*seen[0].acc[defs.NUM_ACC - 1]))
        before = abs(complex(*plain[channel][0].acc[defs.NUM_ACC - 1]))
        suppression = 20 * math.log10(before / max(after, 1.0))
        figures.append(suppression)
        print(f"FIGURE notch_two_tone_suppression {hz / 1e6:.1f} MHz {suppression:.1f} dB (limit {SUPPRESSION})")
        if suppression < SUPPRESSION:
            problems.append(f"the tone at {hz / 1e6:.1f} MHz is suppressed by {suppression:.1f} dB, "
                            f"the specification asks {SUPPRESSION} dB")
    if problems:
        raise checks.Failure("; ".join(problems))
    return (f"both tones within {worst / 1e3:.1f} kHz from sample {BOUND} on, suppressed by {figures[0]:.1f} and "
            f"{figures[1]:.1f} dB")
