"""Prompt SNR under DME pulse pairs over 2 ms against the floating-point blanker."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import plain_secondary  # noqa: E402
from jndmodel.blanker import dme_pairs, pooled_snr_db  # noqa: E402
from top_dme_snr import (AMPLITUDE, BLANKED_INPUTS, DUTY, FIRST_START, FLOOR_SHIFT, GUARD, LIMIT_DB,  # noqa: E402
                         NOISE_SIGMA, PULSE_DB, THRESHOLD, UNBLANKED_INPUT, channel_plan)

# The channels, pulse statistics and blanker settings of top_dme_snr over 20 epochs of 1,023
# chips. A channel starts on its first epoch after FIRST_START, at the latest on sample 11,625,
# so its 20th dump falls by sample 124,125.
EPOCHS = 20
SAMPLES = 126_000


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
    for fe_input in BLANKED_INPUTS + (UNBLANKED_INPUT,):
        for offset in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY, reg.BLANK_DUTY_SEQ, reg.BLANK_STATUS):
            case.rv(case.blanker_reg(fe_input, offset))

    case.check("host_log")
    case.check("dumps", min_dumps=len(plan) * EPOCHS, min_blanked=12_000)
    case.check("case", module="top_dme_snr_2ms", function="check_snr")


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
    if abs(snr_hw - snr_float) > LIMIT_DB:
        raise checks.Failure(f"prompt SNR {snr_hw:.2f} dB is {snr_hw - snr_float:+.2f} dB from the floating-point "
                             f"blanker's {snr_float:.2f} dB, limit {LIMIT_DB} dB")
    # Without blanking the same signal must miss the limit, or the pulses test nothing
    if snr_off > snr_float - LIMIT_DB:
        raise checks.Failure(f"with blanking off the SNR is {snr_off:.2f} dB, within {LIMIT_DB} dB of the "
                             "reference, so the pulses do not test the blanker")
    return f"hardware {snr_hw:.2f} dB, reference {snr_float:.2f} dB, blanking off {snr_off:.2f} dB"
