"""Prompt SNR under DME pulse pairs over 10 ms against the floating-point blanker, and two tones in a notch."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import Satellite, plain_secondary, tone, tone_channel_words  # noqa: E402
from jndmodel.blanker import dme_pairs, pooled_snr_db  # noqa: E402

# Inputs 0 and 1 carry eight satellites each with DME pulse pairs and blank them, input 2 the
# lines of input 0 with its blanker off. Channels run open loop (profile 0 is all zeros, so
# every update gives back the rates of its dump) over 100 epochs of 1,023 chips, which is 10 ms.
SAMPLES = 576_000
CODE_LEN = 1023
EPOCHS = 100
SATELLITES_PER_INPUT = 8
BLANKED_INPUTS = (0, 1)
UNBLANKED_INPUT = 2
# Input 3 carries the notch's two-tone case, which needs 500,000 samples as well. Doubled by
# the conditioning, the tones reach the notch with interference-to-noise ratios of 16.2 and
# 13.3 dB (noise 0.45 LSB per rail plus the rounding noise of 1/12 LSB^2).
TONE_INPUT = 3
TONES = ((4.9, 7.5e6), (3.5, -4.0e6))
TONE_SIGMA = 0.45
TONE_BOUND = 250_000
TONE_SUPPRESSION = 20.0
TONE_CHANNELS = (62, 63)
TOLERANCE_HZ = 20e3
READ_EVERY = 25_000
NOISE_SIGMA = 2.0
AMPLITUDE = 0.15
PULSE_DB = 20.0
DUTY = 0.03
THRESHOLD = 8.0
GUARD = 40
FLOOR_SHIFT = 10
FIRST_START = 6000
LIMIT_DB = 0.5


def channel_plan():
    """(channel, input, Satellite) for every channel, the same on every build of the case."""
    rng = np.random.default_rng(2026)
    plan = []
    for fe_input in BLANKED_INPUTS:
        for index in range(SATELLITES_PER_INPUT):
            inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
            sat = Satellite(fe_input, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-3000, 3000)),
                            int(rng.integers(0, 6000)), amplitude=AMPLITUDE, phase=float(rng.uniform(0, 2 * np.pi)))
            plan.append((8 * fe_input + index, fe_input, sat))
    # the unblanked copy of input 0 is tracked by channels 16 to 23
    for index in range(SATELLITES_PER_INPUT):
        sat = plan[index][2]
        twin = Satellite(UNBLANKED_INPUT, (sat.pilot[1], sat.pilot[3]), (sat.data[1], sat.data[3]), CODE_LEN,
                         sat.doppler, sat.epoch_sample, amplitude=AMPLITUDE, phase=sat.phase)
        plan.append((8 * UNBLANKED_INPUT + index, UNBLANKED_INPUT, twin))
    return plan


def build(case):
    case.noise(SAMPLES + 64, sigma=NOISE_SIGMA)
    plan = channel_plan()
    for _, fe_input, sat in plan:
        if fe_input in BLANKED_INPUTS:
            sat.render(case)
    noise_power = 2 * NOISE_SIGMA ** 2
    for fe_input in BLANKED_INPUTS:
        case.add_interference(fe_input, dme_pairs(case.fe_periods, peak_power=10 ** (PULSE_DB / 10) * noise_power,
                                                  duty=DUTY, seed=70 + fe_input, offset_hz=1.3e6 - 0.4e6 * fe_input))
    case.copy_input(0, UNBLANKED_INPUT)
    rng = np.random.default_rng(71)
    entry = case.fe[TONE_INPUT]
    entry["noise"] = TONE_SIGMA * (rng.normal(0, 1, case.fe_periods) + 1j * rng.normal(0, 1, case.fe_periods))
    entry["signal"] = np.zeros(case.fe_periods, np.complex128)
    for amplitude, hz in TONES:
        case.add_interference(TONE_INPUT, tone(case.fe_periods, amplitude, hz, float(rng.uniform(0, 2 * np.pi)))[0])

    reg = case.reg
    for section in range(2):
        case.notch(TONE_INPUT, section)
    for fe_input in BLANKED_INPUTS:
        case.blanker(fe_input, THRESHOLD, GUARD, GUARD, FLOOR_SHIFT, window=16)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    for channel, _, sat in plan:
        start, frac, phase = sat.aligned_start(FIRST_START)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec))
    # the notch output of front-end period j is correlator sample j + FE_DELAY
    for channel, (_, hz) in zip(TONE_CHANNELS, TONES):
        case.start_channel(channel, tone_channel_words(case, TONE_INPUT, hz, TONE_BOUND + case.defs.FE_DELAY,
                                                       TONE_BOUND, sec))
    case.r(reg.REG_REFUSED_COUNT, 0)
    for at in range(READ_EVERY, SAMPLES - 500, READ_EVERY):
        case.wait(at)
        for section in range(2):
            case.rv(case.notch_reg(TONE_INPUT, reg.NOTCH0_FREQ + reg.NOTCH_SECTION_STRIDE * section))
    case.wait(SAMPLES - 300)
    for fe_input in BLANKED_INPUTS + (UNBLANKED_INPUT,):
        for offset in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY, reg.BLANK_DUTY_SEQ, reg.BLANK_STATUS):
            case.rv(case.blanker_reg(fe_input, offset))

    case.check("host_log")
    case.check("dumps", min_dumps=len(plan) * EPOCHS, min_blanked=60_000)
    case.check("case", module="top_dme_snr", function="check_snr")
    case.check("case", module="top_dme_snr", function="check_two_tones")


def check_snr(directory, check, checks):
    import check_dumps

    plan = channel_plan()
    blanked = [channel for channel, fe_input, _ in plan if fe_input in BLANKED_INPUTS]
    unblanked = [channel for channel, fe_input, _ in plan if fe_input == UNBLANKED_INPUT]
    exact = check_dumps.replay_of(directory)
    reference = check_dumps.replay_of(directory, exact_blanker=False)
    hardware = check_dumps.pilot_prompts(directory, exact, blanked + unblanked, EPOCHS)
    floating = check_dumps.model_prompts(reference, blanked, EPOCHS)

    snr_hw, per_hw, error_hw = pooled_snr_db([hardware[c] for c in blanked])
    snr_float, per_float, error_float = pooled_snr_db([floating[c] for c in blanked])
    snr_off, _, error_off = pooled_snr_db([hardware[c] for c in unblanked])
    differences = np.array(per_hw) - np.array(per_float)
    error_difference = float(np.std(differences, ddof=1) / math.sqrt(len(differences)))
    duty = [float(np.mean(reference.segments[0].samples.blank[k, FIRST_START:])) for k in BLANKED_INPUTS]
    print(f"prompt SNR over {EPOCHS} epochs of {len(blanked)} channels: hardware {snr_hw:.2f} dB "
          f"(standard error {error_hw:.2f}), floating-point blanker {snr_float:.2f} dB (standard error "
          f"{error_float:.2f}), blanking off {snr_off:.2f} dB over {len(unblanked)} channels (standard error "
          f"{error_off:.2f}); per-channel difference {differences.mean():+.3f} dB, standard error "
          f"{error_difference:.3f}; reference blanks {', '.join(f'{100 * d:.1f}%' for d in duty)}")
    print(f"FIGURE dme_prompt_snr hardware {snr_hw:.2f} dB, floating-point blanker {snr_float:.2f} dB, "
          f"difference {snr_hw - snr_float:+.2f} dB (limit {LIMIT_DB}), blanking off {snr_off:.2f} dB")
    if abs(snr_hw - snr_float) > LIMIT_DB:
        raise checks.Failure(f"prompt SNR {snr_hw:.2f} dB is {snr_hw - snr_float:+.2f} dB from the floating-point "
                             f"blanker's {snr_float:.2f} dB, limit {LIMIT_DB} dB")
    # The measure must be able to fail: without blanking the same signal misses the limit
    if snr_off > snr_float - LIMIT_DB:
        raise checks.Failure(f"with blanking off the SNR is {snr_off:.2f} dB, within {LIMIT_DB} dB of the "
                             "reference, so the pulses do not test the blanker")
    return f"hardware {snr_hw:.2f} dB, reference {snr_float:.2f} dB, blanking off {snr_off:.2f} dB"


def check_two_tones(directory, check, checks):
    """Both tones within 20 kHz of a section from the bound on, and suppressed by 20 dB after it."""
    import check_dumps
    from jndmodel import regs
    from jndmodel.notch import freq_hz

    defs = check_dumps.defs
    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    enabled = min(w.period for w in segment.host.notch_writes[TONE_INPUT] if not w.freq)
    base = regs.NOTCH_WINDOW + regs.NOTCH_STRIDE * TONE_INPUT
    reads = {}
    for entry in checks.host_log(directory):
        if entry["command"] == "RV" and entry["addr"] - base in (regs.NOTCH0_FREQ, regs.NOTCH1_FREQ):
            reads.setdefault(entry["sample"] // READ_EVERY, []).append((entry["sample"], freq_hz(entry["data"])))
    late = [pair for pair in reads.values() if len(pair) == 2 and pair[0][0] >= enabled + TONE_BOUND]
    if len(late) < (SAMPLES - TONE_BOUND) // READ_EVERY - 2:
        raise checks.Failure(f"only {len(late)} pairs of frequency reads after the bound")
    worst = 0.0
    for pair in late:
        for _, hz in TONES:
            error = min(abs(estimate - hz) for _, estimate in pair)
            worst = max(worst, error)
            if error > TOLERANCE_HZ:
                raise checks.Failure(f"at sample {pair[0][0]} no section is within {TOLERANCE_HZ / 1e3:.0f} kHz of "
                                     f"the tone at {hz / 1e6:.1f} MHz (estimates "
                                     f"{', '.join(f'{e / 1e6:.4f}' for _, e in pair)} MHz)")
    logged = check_dumps.hardware_dumps(directory, expected)
    plain = check_dumps.without_notches(directory, expected, TONE_CHANNELS)
    figures = []
    for channel, (_, hz) in zip(TONE_CHANNELS, TONES):
        seen = [r for r in logged.get((0, channel), []) if r.pilot_done]
        if not seen or not plain[channel]:
            raise checks.Failure(f"channel {channel} has no dump over the suppression window")
        after = abs(complex(*seen[0].acc[defs.NUM_ACC - 1]))
        before = abs(complex(*plain[channel][0].acc[defs.NUM_ACC - 1]))
        suppression = 20 * math.log10(before / max(after, 1.0))
        figures.append(suppression)
        print(f"FIGURE notch_two_tone_suppression {hz / 1e6:.1f} MHz {suppression:.1f} dB (limit {TONE_SUPPRESSION})")
        if suppression < TONE_SUPPRESSION:
            raise checks.Failure(f"the tone at {hz / 1e6:.1f} MHz is suppressed by {suppression:.1f} dB, "
                                 f"the specification asks {TONE_SUPPRESSION} dB")
    return (f"both tones within {worst / 1e3:.1f} kHz from the bound on, suppressed by "
            f"{figures[0]:.1f} and {figures[1]:.1f} dB")
