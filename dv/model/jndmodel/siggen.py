"""Signal generator: GNSS-like codes with Doppler, noise and 4-bit quantization on four inputs."""

from dataclasses import dataclass
import math

import numpy as np

from . import defs
from .cond import FeInput
from .codes import CodeCache, CodeMemory, secondary_code

SAMPLE_RATE = 450e6 / defs.CLK_PER_SAMPLE


@dataclass
class Component:
    """One code component of a signal. quadrature puts it on the Q arm (pilot of E5b or L5)."""

    code: object
    weight: float = 1.0
    quadrature: bool = False
    data_bits: list = None
    data_epochs: int = 1


@dataclass
class Signal:
    """A satellite signal as seen at one input.

    chip_rate: chips per sample (for example 10.23e6 / 56.25e6).
    chip0: code phase in chips (since chip 0 of epoch 0) at sample 0.
    doppler: carrier frequency in Hz at sample 0, doppler_rate in Hz/s.
    cn0: carrier-to-noise density in dB-Hz (None: noiseless amplitude `amplitude`).
    """

    components: list
    chip_rate: float
    chip0: float = 0.0
    doppler: float = 0.0
    doppler_rate: float = 0.0
    phase0: float = 0.0
    cn0: float = None
    amplitude: float = 1.0


def code_chips(code, memory, cache=None):
    cache = cache or CodeCache()
    return cache.primary(code, memory)


def render(signals, count, noise_sigma=2.0, seed=0, memory=None, scale=1.0, start=0):
    """Complex baseband samples of one input before quantization, noise included.

    The amplitude of a signal with C/N0 given follows A^2 = C/N0 * total noise power / fs.
    """
    rng = np.random.default_rng(seed)
    memory = memory or CodeMemory()
    cache = CodeCache()
    n = np.arange(start, start + count, dtype=np.float64)
    t = n / SAMPLE_RATE
    total = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * noise_sigma
    noise_power = 2 * noise_sigma ** 2
    for signal in signals:
        if signal.cn0 is None:
            amplitude = signal.amplitude
        else:
            amplitude = math.sqrt(10 ** (signal.cn0 / 10) * noise_power / SAMPLE_RATE)
        position = signal.chip0 + signal.chip_rate * (n - start)
        baseband = np.zeros(count, dtype=np.complex128)
        for component in signal.components:
            code = component.code
            chips = code_chips(code, memory, cache).astype(np.int64)
            chip_index = np.floor(position).astype(np.int64)
            epoch = np.floor_divide(chip_index, code.code_len)
            within = chip_index - epoch * code.code_len
            value = 1.0 - 2.0 * chips[within]
            if code.boc:
                half = (position - np.floor(position)) >= 0.5
                value = value * np.where(half, -1.0, 1.0)
            sec = secondary_code(code, memory.scode)
            value = value * (1.0 - 2.0 * sec[np.mod(epoch, len(sec))])
            if component.data_bits:
                bits = np.asarray(component.data_bits, dtype=np.int64)
                symbol = np.floor_divide(epoch, component.data_epochs)
                value = value * (1.0 - 2.0 * bits[np.mod(symbol, len(bits))])
            baseband += component.weight * value * (1j if component.quadrature else 1.0)
        phase = signal.phase0 + 2 * math.pi * (signal.doppler * t + 0.5 * signal.doppler_rate * t * t)
        total += amplitude * baseband * np.exp(1j * phase)
    return total * scale


def quantize(values):
    """4-bit two's complement per rail, rounding to nearest and clipping to -8..7."""
    i = np.clip(np.floor(values.real + 0.5), -8, 7).astype(np.int64)
    q = np.clip(np.floor(values.imag + 0.5), -8, 7).astype(np.int64)
    return i, q


def fe_input(values, missing=(), double=(), seed=0):
    """FeInput from complex samples; `missing` and `double` list sample periods with strobe faults.

    A double strobe carries a random first pair that the second (the real sample) replaces.
    Returns (FeInput, first pairs of the doubles as (i, q) arrays).
    """
    i, q = quantize(values)
    kind = np.full(len(i), ord("N"), dtype=np.uint8)
    for index in missing:
        if 0 <= index < len(kind):
            kind[index] = ord("M")
    for index in double:
        if 0 <= index < len(kind):
            kind[index] = ord("D")
    rng = np.random.default_rng(seed + 7)
    first_i = rng.integers(-8, 8, len(i))
    first_q = rng.integers(-8, 8, len(i))
    i = np.where(kind == ord("M"), 0, i)
    q = np.where(kind == ord("M"), 0, q)
    return FeInput(kind, i, q), (first_i, first_q)


def carrier_rate_word(doppler):
    """Carrier rate register value (cycles per sample times 2^48) for a Doppler in Hz."""
    return int(round(doppler / SAMPLE_RATE * (1 << 48)))


def code_rate_word(chip_rate):
    """Code rate register value (U2.30 chips per sample)."""
    return int(round(chip_rate * (1 << 30)))


def start_frac_word(chip_fraction):
    return int(round(chip_fraction * (1 << 32))) & 0xFFFFFFFF
