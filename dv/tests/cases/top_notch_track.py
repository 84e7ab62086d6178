"""Notches at the top level: one tone, a swept tone, a tone between blanked pulses, and satellites under a tone."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import Satellite, plain_secondary, tone, tone_channel_words  # noqa: E402
from jndmodel.blanker import dme_pairs, pooled_snr_db  # noqa: E402

# Both sections of every notch run with R = 6 and STEP = 14 from estimates of 0, as in the
# specification's performance table. The conditioning doubles the 4-bit samples, so a tone of
# amplitude 7 in noise of 0.41 LSB per rail, plus the rounding noise of 1/12 LSB^2, reaches the
# notch with the table's interference-to-noise ratio of 19.9 dB. Per input (amplitude, Hz,
# noise): 0 a fixed tone, 1 the same kind of tone swept at 1 MHz per ms from sample 60,000,
# 2 a tone at 11.3 dB between DME pulse pairs that the blanker removes, 3 eight satellites
# under a tone at 7.3 dB, whose prompt SNR must gain 3 dB on the same channels without the
# notch (rerun by the model on the same file). Convergence is judged on the frequency
# registers against the tone itself. Suppression is the correlation of the notch output with
# the tone (a channel with a constant code at the tone's frequency) over samples 60,000 to
# 120,000, against the same correlation without the notch, which the model computes.
SAMPLES = 151_000
TOLERANCE_HZ = 20e3
BOUND = 60_000
SWEEP_HZ_PER_SAMPLE = 1e9 / 56.25e6
READ_EVERY = 2500
TONES = {0: (7.0, -8.6e6, 0.41), 1: (7.0, 3.0e6, 0.41), 2: (3.0, 6.6e6, 0.5), 3: (5.0, 1.7e6, 1.5)}
SUPPRESSION = {0: 35.0, 2: 35.0}
SNR_GAIN_DB = 3.0
CODE_LEN = 1023
SATELLITES = 8
TONE_CHANNELS = {0: 0, 2: 16}
FLOOR_SHIFT = 10


def satellites():
    rng = np.random.default_rng(44)
    sats = []
    for index in range(SATELLITES):
        inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
        sats.append(Satellite(3, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-3000, 3000)),
                              int(rng.integers(0, 5000)), amplitude=0.3, phase=float(rng.uniform(0, 2 * np.pi))))
    return sats


def tone_frequency(fe_input, period):
    """Frequency of the tone of an input in a front-end period."""
    hz = TONES[fe_input][1]
    if fe_input == 1 and period >= BOUND:
        hz += SWEEP_HZ_PER_SAMPLE * (period - BOUND)
    return hz


def build(case):
    d = case.defs
    periods = SAMPLES + 64
    case.noise(periods)
    rng = np.random.default_rng(12)
    for fe_input, (amplitude, hz, sigma) in TONES.items():
        case.fe[fe_input]["noise"] = rng.normal(0, sigma, periods) + 1j * rng.normal(0, sigma, periods)
        case.fe[fe_input]["signal"] = np.zeros(periods, np.complex128)
        sweep = BOUND if fe_input == 1 else None
        values, _ = tone(periods, amplitude, hz, float(rng.uniform(0, 2 * np.pi)), sweep, SWEEP_HZ_PER_SAMPLE)
        case.add_interference(fe_input, values)
    case.add_interference(2, dme_pairs(periods, peak_power=30.0 ** 2, duty=0.03, seed=47, offset_hz=-2.2e6))
    sats = satellites()
    for sat in sats:
        sat.render(case)

    reg = case.reg
    for fe_input in range(4):
        for section in range(2):
            case.notch(fe_input, section)
    # the blanker of input 2 starts from a written floor, the mean power of tone and noise at its input
    mean_power = 4 * (3.0 ** 2 + 2 * 0.5 ** 2 + 2 / 12)
    case.w(case.blanker_reg(2, reg.BLANK_FLOOR), int(mean_power * (1 << FLOOR_SHIFT)))
    case.blanker(2, 8.0, 40, 40, FLOOR_SHIFT, train=False)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    # the notch output of front-end period j is correlator sample j + FE_DELAY
    for fe_input, channel in TONE_CHANNELS.items():
        case.start_channel(channel, tone_channel_words(case, fe_input, TONES[fe_input][1], BOUND + d.FE_DELAY,
                                                       BOUND, sec))
    for index, sat in enumerate(sats):
        start, frac, phase = sat.aligned_start(BOUND + d.FE_DELAY)
        case.start_channel(24 + index, sat.words(case, start, frac, phase, sec))
    for at in range(READ_EVERY, SAMPLES - 500, READ_EVERY):
        case.wait(at)
        for fe_input in (0, 1, 2):
            for section in range(2):
                case.rv(case.notch_reg(fe_input, reg.NOTCH0_FREQ + reg.NOTCH_SECTION_STRIDE * section))

    case.check("host_log")
    case.check("dumps", min_dumps=2 + SATELLITES * 15)
    case.check("case", module="top_notch_track", function="check_notches")


def frequency_reads(directory, checks, fe_input):
    """(notch period, [F of section 0, F of section 1]) of every read pair of an input, in order."""
    from jndmodel import regs
    from jndmodel.notch import freq_hz

    reads = {}
    base = regs.NOTCH_WINDOW + regs.NOTCH_STRIDE * fe_input
    for entry in checks.host_log(directory):
        if entry["command"] == "RV" and entry["addr"] - base in (regs.NOTCH0_FREQ, regs.NOTCH1_FREQ):
            if entry["resp"] != "OKAY":
                raise checks.Failure(f"read of {entry['addr']:#06x} answered {entry['resp']}")
            reads.setdefault(entry["sample"] // READ_EVERY, []).append((entry["sample"], freq_hz(entry["data"])))
    return [(pair[0][0], [hz for _, hz in pair]) for pair in reads.values() if len(pair) == 2]


def converged_from(reads, fe_input, lag):
    """First read period from which some section stays within the tolerance of the tone."""
    first = 0
    for period, estimates in reads:
        if min(abs(hz - tone_frequency(fe_input, period - lag)) for hz in estimates) > TOLERANCE_HZ:
            first = period + READ_EVERY
    return first


def check_notches(directory, check, checks):
    import check_dumps

    defs = check_dumps.defs
    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    enabled = min(w.period for w in segment.host.notch_writes[0] if not w.freq)
    # the notch works in period t on the sample of front-end period t - COND_DELAY - BLANK_DELAY
    lag = defs.COND_DELAY + defs.BLANK_DELAY
    lines = []
    for fe_input in (0, 1, 2):
        reads = frequency_reads(directory, checks, fe_input)
        if len(reads) < SAMPLES // READ_EVERY - 2:
            raise checks.Failure(f"input {fe_input}: only {len(reads)} pairs of frequency reads")
        start = converged_from(reads, fe_input, lag)
        worst = max(min(abs(hz - tone_frequency(fe_input, period - lag)) for hz in estimates)
                    for period, estimates in reads if period >= enabled + BOUND)
        lines.append(f"input {fe_input} within {TOLERANCE_HZ / 1e3:.0f} kHz from sample {start - enabled}, "
                     f"worst {worst / 1e3:.1f} kHz after {BOUND}")
        if start > enabled + BOUND:
            raise checks.Failure(f"input {fe_input}: the estimates leave {TOLERANCE_HZ / 1e3:.0f} kHz of the tone "
                                 f"until sample {start - enabled} after the enable, bound {BOUND}")

    logged = check_dumps.hardware_dumps(directory, expected)
    plain = check_dumps.without_notches(directory, expected, list(TONE_CHANNELS.values()) + [24 + k for k in
                                                                                          range(SATELLITES)])
    for fe_input, channel in TONE_CHANNELS.items():
        seen = [r for r in logged.get((0, channel), []) if r.pilot_done]
        if not seen or not plain[channel]:
            raise checks.Failure(f"channel {channel} has no dump over the suppression window")
        after = abs(complex(*seen[0].acc[defs.NUM_ACC - 1]))
        before = abs(complex(*plain[channel][0].acc[defs.NUM_ACC - 1]))
        suppression = 20 * math.log10(before / max(after, 1.0))
        lines.append(f"input {fe_input} suppression {suppression:.1f} dB")
        print(f"FIGURE notch_suppression input {fe_input} {suppression:.1f} dB (limit {SUPPRESSION[fe_input]})")
        if suppression < SUPPRESSION[fe_input]:
            raise checks.Failure(f"input {fe_input}: the tone is suppressed by {suppression:.1f} dB, "
                                 f"the specification asks {SUPPRESSION[fe_input]} dB")

    channels = [24 + k for k in range(SATELLITES)]
    count = min(len(plain[c]) for c in channels)
    on = check_dumps.pilot_prompts(directory, expected, channels, count)
    snr_on, _, error_on = pooled_snr_db([on[c] for c in channels])
    snr_off, _, error_off = pooled_snr_db([[complex(*r.acc[defs.NUM_ACC - 1]) for r in plain[c][:count]]
                                           for c in channels])
    lines.append(f"prompt SNR {snr_on:.2f} dB with the notch, {snr_off:.2f} dB without (standard errors "
                 f"{error_on:.2f} and {error_off:.2f}, {count} dumps a channel)")
    print("; ".join(lines))
    if snr_on < snr_off + SNR_GAIN_DB:
        raise checks.Failure(f"prompt SNR {snr_on:.2f} dB with the notch against {snr_off:.2f} dB without, "
                             f"expected a gain of at least {SNR_GAIN_DB} dB")
    return f"converged, suppressed and SNR {snr_on - snr_off:+.1f} dB with the notch"
