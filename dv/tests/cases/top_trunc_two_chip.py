"""Truncated LFSR codes at one to two chips per sample, so epoch ends and register-A reloads fall inside two-chip advances.

Each channel tracks open loop a signal made here from its own LFSR definition (register A with its
short cycle, register B, the truncation), at exactly the channel's code rate. The code rates make
most samples advance two chips, so the chip before an epoch end or an A reload is often skipped.
The wide tap offsets read across the epoch edge. Every dump must match the model, each prompt must
stand far above the noise, which it does only when the chips follow the specification's
definition, and the case counts how often the corner was met.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import lfsr_sequence, plain_secondary  # noqa: E402

SAMPLES = 6000
START = 500
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
# channel: (input, CODE_LEN, code rate word, A_SHORT, (taps A, init A, N_A), (taps B, init B, N_B), taps)
CHANNELS = {
    0: (0, 255, 0x7FFF_FFFF, 0, (0x2811, 0x0123, 14), (0x1325, 0x3ABC, 14), (-127, -64, 0, 64, 127)),
    9: (1, 257, 0x7000_0000, 100, (0x0009, 0x0055, 7), (0x1325, 0x1111, 14), (-96, -32, 0, 32, 96)),
    18: (2, 301, 0x7FF0_0000, 150, (0x2811, 0x2F0F, 14), (0x0000_0009, 0x1ABCDEF, 25), (-127, -3, 0, 3, 127)),
    27: (3, 1023, 0x6400_0000, 511, (0x0000_0009, 0x7, 5), (0x1325, 0x0ACE, 14), (-64, -32, 0, 32, 64)),
    36: (0, 203, 0x7FFF_FFFF, 67, (0x2811, 0x3333, 14), (0x1325, 0x0F0F, 14), (-127, -127, 0, 127, 127)),
}
# a prompt must stand this far above the noise of an uncorrelated sum
PROMPT_MARGIN = 3.0
AMPLITUDE = 2.0


def chips(code_len, a_short, reg_a, reg_b):
    """One epoch of the code by the specification: A reloads every A_SHORT chips, both reload at the end."""
    taps_a, init_a, stages_a = reg_a
    taps_b, init_b, stages_b = reg_b
    period_a = a_short if a_short else code_len
    a = lfsr_sequence(taps_a, init_a, stages_a, period_a)
    b = lfsr_sequence(taps_b, init_b, stages_b, code_len)
    return a[np.arange(code_len) % period_a] ^ b


def code_word(channel, code_len):
    """The channel's shadow words for its LFSR pilot and data codes."""
    _, _, _, a_short, reg_a, reg_b, _ = CHANNELS[channel]
    return (reg_a[0], reg_a[1], reg_b[0], reg_b[1], reg_a[2], reg_b[2]), a_short


def corner_counts(code_len, rate, a_short, samples):
    """Epoch ends and A reloads passed inside a two-chip advance, over `samples` samples from chip 0."""
    chip = (np.arange(samples + 1, dtype=np.int64) * (4 * rate)) >> 32
    ends = reloads = 0
    for before, after in zip(chip[:-1], chip[1:]):
        position = before % code_len
        if after - before != 2:
            continue
        if position + 2 >= code_len:
            ends += 1
        elif a_short and (position + 2) // a_short > position // a_short:
            reloads += 1
    return ends, reloads


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    case.queue(0, RING_BASE, RING_SIZE)
    for channel, (fe_input, code_len, rate, a_short, reg_a, reg_b, taps) in CHANNELS.items():
        epoch = chips(code_len, a_short, reg_a, reg_b)
        # front-end period j is processed as sample j + FE_DELAY; chip 0 of the code on START
        n = np.arange(case.fe_periods) + defs.FE_DELAY - START
        index = np.floor(n * (rate / (1 << 30))).astype(np.int64) % code_len
        case.add_waveform(fe_input, AMPLITUDE * (1.0 - 2.0 * epoch[index]).astype(np.complex128))
        code, short = code_word(channel, code_len)
        words = case.channel_words(code_len, code, code, fe_input=fe_input, sec=sec, taps=taps,
                                   a_short=short | (short << 16), code_rate=rate, start_sample=START)
        case.start_channel(channel, words)
    case.epochs(2500, 2500)
    case.wait(SAMPLES - 200)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("dumps", min_dumps=80)
    case.check("model")
    case.check("case", module="top_trunc_two_chip", function="check_prompts")


def check_prompts(directory, check, lib):
    """Prompt power against the noise of a sum of as many samples, and the corners met."""
    import check_dumps

    expected = check_dumps.replay_of(directory)
    grouped = check_dumps.hardware_dumps(directory, expected)
    lines = []
    for channel, (_, code_len, rate, a_short, _, _, _) in CHANNELS.items():
        records = [r for r in grouped.get((0, channel), []) if r.pilot_done][1:]
        if len(records) < 5:
            raise lib.Failure(f"channel {channel}: {len(records)} pilot dumps after the first")
        samples = code_len / (rate / (1 << 30))
        # the 6-bit conditioned sample is twice the 4-bit one, and the wipe-off scales it by 15
        noise = 2 * 15 * 2.0 * np.sqrt(2 * samples)
        weakest = min(abs(complex(*r.acc[6])) for r in records)
        if weakest < PROMPT_MARGIN * noise:
            raise lib.Failure(f"channel {channel}: weakest prompt {weakest:.0f}, noise {noise:.0f}, so the chips do "
                              "not follow the code definition")
        ends, reloads = corner_counts(code_len, rate, a_short, 5500 - START)
        if ends < 5 or (a_short and reloads < 5):
            raise lib.Failure(f"channel {channel}: only {ends} epoch ends and {reloads} A reloads inside two-chip "
                              "advances, so the case misses its corner")
        lines.append(f"ch {channel}: prompt {weakest / noise:.0f} times the noise, {ends} ends and {reloads} "
                     "reloads in two-chip advances")
    return "; ".join(lines)
