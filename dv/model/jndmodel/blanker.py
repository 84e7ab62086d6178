"""Floating-point pulse blanker, the reference for the blanked prompt SNR, and DME pulse pairs."""

import math

import numpy as np

from .siggen import SAMPLE_RATE

DME_PULSE_WIDTH = 3.5e-6
DME_PAIR_SPACING = 12e-6


def dme_pairs(count, peak_power, duty, seed=0, offset_hz=0.0, start=0):
    """X-mode DME pulse pairs: Gaussian pulses of 3.5 us half-amplitude width, 12 us apart.

    peak_power: peak pulse power (same units as the noise power per complex sample).
    duty: fraction of time covered by pulses, counting 3.5 us per pulse.
    """
    rng = np.random.default_rng(seed)
    rate = duty / (2 * DME_PULSE_WIDTH)
    duration = count / SAMPLE_RATE
    pairs = rng.poisson(rate * duration)
    times = np.sort(rng.uniform(0, duration, pairs))
    t = (np.arange(start, start + count)) / SAMPLE_RATE
    envelope = np.zeros(count)
    sigma = DME_PULSE_WIDTH / (2 * math.sqrt(2 * math.log(2)))
    span = int(4 * sigma * SAMPLE_RATE) + 1
    for at in times:
        for centre in (at, at + DME_PAIR_SPACING):
            index = int(centre * SAMPLE_RATE)
            lo, hi = max(index - span, 0), min(index + span, count)
            if lo < hi:
                envelope[lo:hi] += np.exp(-0.5 * ((t[lo:hi] - start / SAMPLE_RATE - centre) / sigma) ** 2)
    phase = 2 * math.pi * offset_hz * t + rng.uniform(0, 2 * math.pi)
    return math.sqrt(peak_power) * envelope * np.exp(1j * phase)


def blank_float(values, threshold, noise_power=None, pre=0, post=0, window=4096):
    """Blank flags of a float blanker: |x|^2 over threshold times the noise floor, widened by guards.

    The noise floor is the running median power over `window` samples (or `noise_power` if given).
    """
    power = np.abs(values) ** 2
    if noise_power is None:
        floor = np.empty(len(values))
        for start in range(0, len(values), window):
            floor[start:start + window] = np.median(power[start:start + window])
    else:
        floor = np.full(len(values), noise_power)
    hit = power > threshold * floor
    flags = hit.copy()
    for shift in range(1, pre + 1):
        flags[:-shift] |= hit[shift:]
    for shift in range(1, post + 1):
        flags[shift:] |= hit[:-shift]
    return flags


def prompt_snr_db(prompts):
    """Coherent prompt SNR in dB from complex prompt values: in-phase power over the quadrature variance."""
    prompts = np.asarray(prompts, dtype=np.complex128)
    rotation = np.exp(-1j * np.angle(prompts.mean()))
    aligned = prompts * rotation
    return 10 * math.log10(aligned.real.mean() ** 2 / aligned.imag.var())
