"""Adaptive notch: coefficients, the filter against a floating-point one, adaptation and the
performance figures of the specification, and the front-end chain's delays."""

import math

import numpy as np

from jndmodel import defs, regs
from jndmodel.blanker import BlankerWrite, dme_pairs
from jndmodel.cond import CondSamples, front_chain
from jndmodel.notch import NotchWrite, Section, coefficients, freq_hz, notch_chain

FS = 450e6 / defs.CLK_PER_SAMPLE
TOLERANCE_HZ = 20e3


def notch_ctrl(enable=1, radius=6, step=14):
    return (enable << regs.NOTCH_CTRL_EN) | (radius << regs.NOTCH_RADIUS_LSB) | (step << regs.NOTCH_STEP_LSB)


def both_sections(period=0, **fields):
    return [NotchWrite(period, s, False, notch_ctrl(**fields)) for s in range(defs.NOTCH_SECTIONS)]


def tones(count, specs, sigma=1.5, seed=1, sweep_from=None, sweep_rate=0.0):
    """6-bit samples of tones (amplitude, Hz) plus complex Gaussian noise, rounded as the specification says."""
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    values = rng.normal(0, sigma, count) + 1j * rng.normal(0, sigma, count)
    for amplitude, hz in specs:
        frequency = np.full(count, hz)
        if sweep_from is not None:
            frequency = np.where(n < sweep_from, hz, hz + sweep_rate * (n - sweep_from))
        phase = 2 * np.pi * np.concatenate([[0.0], np.cumsum(frequency[:-1])]) / FS
        values = values + amplitude * np.exp(1j * (phase + rng.uniform(0, 2 * np.pi)))
    x_i = np.clip(np.floor(values.real + 0.5), -32, 31).astype(np.int64)
    x_q = np.clip(np.floor(values.imag + 0.5), -32, 31).astype(np.int64)
    return x_i, x_q, frequency if sweep_from is not None else None


def suppression_db(x_i, x_q, out_i, out_q, hz, lo, hi):
    """Tone power in the input over that in the output, by correlation over samples lo .. hi-1."""
    n = np.arange(lo, hi)
    reference = np.exp(-2j * np.pi * hz * n / FS)
    before = np.sum((x_i[n] + 1j * x_q[n]) * reference)
    after = np.sum((out_i[n + defs.NOTCH_DELAY] + 1j * out_q[n + defs.NOTCH_DELAY]) * reference)
    return 20 * math.log10(abs(before) / abs(after))


def converged_from(freqs, truth):
    """First sample from which some section stays within the tolerance of the tone."""
    near = np.zeros(len(freqs[0]), dtype=bool)
    for section in freqs:
        hz = np.array([freq_hz(int(v)) for v in section])
        near |= np.abs(hz - truth) <= TOLERANCE_HZ
    misses = np.nonzero(~near)[0]
    return int(misses[-1]) + 1 if len(misses) else 0


def test_coefficients_follow_the_exponential():
    rng = np.random.default_rng(3)
    worst = 0.0
    for word in list(rng.integers(0, 1 << 32, 3000)) + [0, 1 << 31, (1 << 32) - 1, 0x00FFF000]:
        c, s = coefficients(int(word))
        exact = (1 << 14) * np.exp(2j * np.pi * int(word) / 2 ** 32)
        worst = max(worst, abs(complex(c, s) - exact))
    assert worst < 3.0


def float_section(x, freqs, radius):
    """The section's equations in floating point: v = 256*x + r*w, e = v - w with w = exp(jF)*v."""
    v = 0j
    out = np.zeros(len(x), dtype=np.complex128)
    r = 1 - 2.0 ** -radius
    for t in range(len(x)):
        w = v * np.exp(2j * np.pi * freqs[t] / 2 ** 32)
        v = 256 * x[t] + r * w
        out[t] = (v - w) / 256
    return out


def test_section_matches_a_floating_point_filter():
    count = 20000
    x_i, x_q, _ = tones(count, [(15, 3.3e6)], seed=2)
    out_i, out_q, flags, freqs = Section().run(x_i, x_q, np.zeros(count, bool), count,
                                               [NotchWrite(0, 0, False, notch_ctrl(radius=5, step=12))])
    reference = float_section(x_i + 1j * x_q, freqs, 5)
    error = np.abs(out_i + 1j * out_q - reference)
    assert not flags.any() and np.percentile(error, 99) < 1.5 and error.max() < 3


def test_disabled_sections_and_the_build_without_notches_delay_by_two():
    rng = np.random.default_rng(4)
    count = 3000
    x_i = rng.integers(-32, 32, count)
    x_q = rng.integers(-32, 32, count)
    flag = rng.random(count) < 0.1
    x_i[flag] = 0
    x_q[flag] = 0
    off = [NotchWrite(0, s, False, notch_ctrl(enable=0)) for s in range(2)] + [NotchWrite(5, 1, True, 12345)]
    for writes, built in ((off, True), (both_sections(), False)):
        out_i, out_q, out_flag, freqs = notch_chain(x_i, x_q, flag, count, writes, built)
        assert (out_i[2:] == x_i[:-2]).all() and (out_q[2:] == x_q[:-2]).all()
        assert (out_flag[2:] == flag[:-2]).all() and out_flag[:2].all()
    # one enabled and then disabled section passes samples after its disable, with a one-sample delay each
    writes = both_sections() + [NotchWrite(1000, s, False, notch_ctrl(enable=0)) for s in range(2)]
    out_i, _, out_flag, _ = notch_chain(x_i, x_q, flag, count, writes)
    assert (out_i[1002:] == x_i[1000:-2]).all() and (out_flag[1002:] == flag[1000:-2]).all()


def test_frequency_write_sets_two_periods_and_drops_the_pending_step():
    count = 400
    x_i, x_q, _ = tones(count, [(21, 5e6)], seed=5)
    writes = both_sections(step=20) + [NotchWrite(200, 0, True, 0x1234_5678)]
    _, _, _, freqs = notch_chain(x_i, x_q, np.zeros(count, bool), count, writes)
    section = freqs[0]
    assert section[200] == section[201] == 0x1234_5678
    assert abs(int(section[202]) - 0x1234_5678) in (0, 1 << 20)
    steps = np.abs(np.diff(section[:199].astype(np.int64)))
    assert set(steps.tolist()) <= {0, 1 << 20}


def test_flagged_samples_freeze_adaptation_and_keep_the_state_rotating():
    count = 120_000
    x_i, x_q, _ = tones(count, [(21, -4.2e6)], seed=6)
    flag = np.zeros(count, dtype=bool)
    flag[80_000:80_400] = True
    x_i[flag] = 0
    x_q[flag] = 0
    out_i, out_q, out_flag, freqs = notch_chain(x_i, x_q, flag, count, both_sections())
    # a step already computed still lands, so each section holds from F[80_002]
    for section in freqs:
        assert (section[80_002:80_402] == section[80_002]).all()
    assert (out_flag[80_002:80_402]).all() and not out_flag[80_402:].any()
    # right after the gap the output is as quiet as before it
    before = np.abs(out_i[79_000:80_000] + 1j * out_q[79_000:80_000]).mean()
    after = np.abs(out_i[80_402:81_402] + 1j * out_q[80_402:81_402]).mean()
    assert after < 1.3 * before


def test_one_tone_converges_and_is_suppressed():
    count = 120_000
    for hz, seed in ((9.7e6, 11), (-6.3e6, 12), (0.4e6, 13)):
        x_i, x_q, _ = tones(count, [(21, hz)], seed=seed)
        out_i, out_q, _, freqs = notch_chain(x_i, x_q, np.zeros(count, bool), count, both_sections())
        assert converged_from(freqs, hz) <= 60_000
        assert suppression_db(x_i, x_q, out_i, out_q, hz, 60_000, count - 2) >= 35


def test_two_tones_converge_and_are_suppressed():
    count = 500_000
    for (first, second), seed in (((7.5e6, -4.0e6), 21), ((-9.0e6, -3.5e6), 22)):
        x_i, x_q, _ = tones(count, [(21, first), (15, second)], seed=seed)
        out_i, out_q, _, freqs = notch_chain(x_i, x_q, np.zeros(count, bool), count, both_sections())
        for hz in (first, second):
            assert converged_from(freqs, hz) <= 250_000
            assert suppression_db(x_i, x_q, out_i, out_q, hz, 250_000, count - 2) >= 20


def test_a_swept_tone_is_tracked():
    count = 120_000
    rate = 1e9 / FS
    x_i, x_q, truth = tones(count, [(21, 2.5e6)], seed=31, sweep_from=60_000, sweep_rate=rate)
    _, _, _, freqs = notch_chain(x_i, x_q, np.zeros(count, bool), count, both_sections())
    error = np.min([np.abs(np.array([freq_hz(int(v)) for v in section]) - truth) for section in freqs], axis=0)
    assert error[60_000:].max() <= TOLERANCE_HZ


def test_blanked_pulses_do_not_disturb_the_estimate():
    count = 120_000
    hz = 6.6e6
    x_i, x_q, _ = tones(count, [(21, hz)], seed=41)
    pulses = np.abs(dme_pairs(count, peak_power=1.0, duty=0.03, seed=47)) > 0.5
    x_i[pulses] = 0
    x_q[pulses] = 0
    out_i, out_q, _, freqs = notch_chain(x_i, x_q, pulses, count, both_sections())
    assert 0.027 < pulses.mean() < 0.033
    assert converged_from(freqs, hz) <= 60_000
    kept = ~pulses
    kept_i = np.where(kept, x_i, 0)
    kept_q = np.where(kept, x_q, 0)
    assert suppression_db(kept_i, kept_q, out_i, out_q, hz, 60_000, count - 2) >= 35


def test_chain_with_nothing_enabled_is_the_plain_delay():
    rng = np.random.default_rng(8)
    count = 2000
    out_i = rng.integers(-32, 32, count)
    out_q = rng.integers(-32, 32, count)
    flag = rng.random(count) < 0.05
    out_i[flag] = 0
    out_q[flag] = 0
    (n_i, n_q, n_flag), _ = front_chain((out_i, out_q, flag), count)
    plain = CondSamples.from_conditioned([(out_i, out_q, flag)] * 4, count)
    assert defs.FE_DELAY == defs.COND_DELAY + defs.BLANK_DELAY + defs.NOTCH_DELAY
    assert (n_i == plain.i[0]).all() and (n_q == plain.q[0]).all() and (n_flag == plain.blank[0]).all()


def test_chain_order_blanker_then_notch():
    count = 4000
    rng = np.random.default_rng(9)
    out_i = rng.integers(-3, 4, count)
    out_q = rng.integers(-3, 4, count)
    out_i[1000:1003] = 30
    flag = np.zeros(count, dtype=bool)
    writes = [BlankerWrite(300, regs.BLANK_FLOOR, 8 << 4), BlankerWrite(300, regs.BLANK_THRESHOLD, 0x80),
              BlankerWrite(300, regs.BLANK_CTRL, (1 << regs.BLANK_EN) | (4 << regs.BLANK_SHIFT_LSB))]
    (n_i, n_q, n_flag), trace = front_chain((out_i, out_q, flag), count, writes, both_sections(300))
    # strobe period 1000 is blanker period 1002 and correlator sample 1132
    assert n_flag[defs.FE_DELAY + 1000:defs.FE_DELAY + 1003].all()
    assert n_flag[:defs.FE_DELAY].all() and trace.blanker.count[-1] >= 3
    assert not n_flag[defs.FE_DELAY + 1003:].any()
