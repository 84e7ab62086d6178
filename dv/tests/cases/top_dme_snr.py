"""Prompt SNR under DME pulse pairs, 10 ms of signal: the blankers against the floating-point blanker.

Inputs 0 to 2 each carry eight E5b-like satellites in noise with X-mode pulse pairs 20 dB above
the noise at 3% duty, and blank them. Input 3 carries the same lines as input 0 with its
blanker off. Every channel runs open loop (profile 0 is all zeros, so each update gives back
the rates of its dump) over 100 epochs of a 1,023-chip code, which is 10 ms.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import Satellite, plain_secondary  # noqa: E402
from jndmodel.blanker import dme_pairs, pooled_snr_db  # noqa: E402

SAMPLES = 576_000
CODE_LEN = 1023
EPOCHS = 100
SATELLITES_PER_INPUT = 8
BLANKED_INPUTS = (0, 1, 2)
UNBLANKED_INPUT = 3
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
    # the unblanked copy of input 0 is tracked by channels 24 to 31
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

    reg = case.reg
    for fe_input in BLANKED_INPUTS:
        case.blanker(fe_input, THRESHOLD, GUARD, GUARD, FLOOR_SHIFT, window=16)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    for channel, _, sat in plan:
        start, frac, phase = sat.aligned_start(FIRST_START)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec))
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.wait(SAMPLES - 300)
    for fe_input in range(4):
        for offset in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY, reg.BLANK_DUTY_SEQ, reg.BLANK_STATUS):
            case.rv(case.blanker_reg(fe_input, offset))

    case.check("host_log")
    case.check("dumps", min_dumps=len(plan) * EPOCHS, min_blanked=100_000)
    case.check("case", module="top_dme_snr", function="check_snr")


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
