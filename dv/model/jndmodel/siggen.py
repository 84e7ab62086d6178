"""Signal generator: GNSS-like codes with Doppler, noise and 4-bit quantization on four inputs."""

from dataclasses import dataclass, replace
import math

import numpy as np

from . import defs
from .cond import FeInput
from .codes import CodeCache, CodeMemory, secondary_code
from . import multipath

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


def echo(signal, amplitude, delay, phase):
    """A reflection of `signal`: `delay` chips later, scaled by `amplitude`, turned by `phase` cycles."""
    cn0 = None if signal.cn0 is None else signal.cn0 + 20 * math.log10(amplitude)
    return replace(signal, chip0=signal.chip0 - delay, phase0=signal.phase0 + 2 * math.pi * phase,
                   amplitude=signal.amplitude * amplitude, cn0=cn0)


class FrontEnd:
    """Ideal anti-alias filter at half the sample rate followed by a centred real FIR.

    Codes are rendered through the whole response from a chip-pulse table, because a
    FIR on the sampled hard chips would keep their aliased edges and a cusp on the
    correlation peak. Noise is white at the sample rate and goes through the FIR alone.
    """

    _pulses = {}

    def __init__(self, taps=None, margin=24, step=1.0 / 256, points=2001):
        self.taps = multipath.filter_taps() if taps is None else np.asarray(taps, dtype=float)
        self.gain = math.sqrt(float(np.sum(self.taps ** 2)))
        self.margin = margin
        self.step = step
        self.points = points

    def noise(self, rng, count, sigma):
        """Filtered complex noise with rail sigma `sigma`, and the passband noise power per sample."""
        extra = len(self.taps) - 1
        raw_sigma = sigma / self.gain
        raw = (rng.standard_normal(count + extra) + 1j * rng.standard_normal(count + extra)) * raw_sigma
        return np.convolve(raw, self.taps, mode="valid"), 2 * raw_sigma ** 2

    def pulse(self, chip_rate, boc):
        """Grid (samples since the chip began) and response to one chip, or one BOC(1,1) chip."""
        key = (self.taps.tobytes(), self.margin, self.step, self.points, chip_rate, boc)
        if key not in self._pulses:
            width = 1.0 / chip_rate
            grid = np.arange(-self.margin, width + self.margin + self.step, self.step)
            freq = np.linspace(0.0, 0.5, self.points)
            weights = np.ones(self.points)
            weights[1:-1:2] = 4
            weights[2:-1:2] = 2
            weights *= 2 * (freq[1] - freq[0]) / 3 * multipath.response(self.taps, freq * SAMPLE_RATE)
            if boc:
                half = width / 2 * np.sinc(freq * width / 2) * weights
                value = (np.cos(2 * np.pi * np.outer(grid - width / 4, freq))
                         - np.cos(2 * np.pi * np.outer(grid - 3 * width / 4, freq))) @ half
            else:
                full = width * np.sinc(freq * width) * weights
                value = np.cos(2 * np.pi * np.outer(grid - width / 2, freq)) @ full
            self._pulses[key] = (grid, value)
        return self._pulses[key]


def _chip_signs(component, chips, sec, chip_index):
    code = component.code
    epoch = np.floor_divide(chip_index, code.code_len)
    within = chip_index - epoch * code.code_len
    value = 1.0 - 2.0 * chips[within]
    value = value * (1.0 - 2.0 * sec[np.mod(epoch, len(sec))])
    if component.data_bits:
        bits = np.asarray(component.data_bits, dtype=np.int64)
        symbol = np.floor_divide(epoch, component.data_epochs)
        value = value * (1.0 - 2.0 * bits[np.mod(symbol, len(bits))])
    return value


def _shaped_code(front_end, component, chips, sec, position, chip_rate):
    grid, pulse = front_end.pulse(chip_rate, component.code.boc)
    reach = int(math.ceil(front_end.margin * chip_rate)) + 1
    base = np.floor(position).astype(np.int64)
    first = int(base.min()) - reach
    signs = _chip_signs(component, chips, sec, np.arange(first, int(base.max()) + reach + 1))
    value = np.zeros(len(position))
    for offset in range(-reach, reach + 1):
        chip_index = base + offset
        since = (position - chip_index) / chip_rate
        value += signs[chip_index - first] * np.interp(since, grid, pulse, left=0.0, right=0.0)
    return value


def render(signals, count, noise_sigma=2.0, seed=0, memory=None, scale=1.0, start=0, front_end=None):
    """Complex baseband samples of one input before quantization, noise included.

    The amplitude of a signal with C/N0 given follows A^2 = C/N0 * total noise power / fs.
    With a FrontEnd, noise_sigma is the rail sigma after its filter and C/N0 refers to the
    passband, where the gain is 1.
    """
    rng = np.random.default_rng(seed)
    memory = memory or CodeMemory()
    cache = CodeCache()
    n = np.arange(start, start + count, dtype=np.float64)
    t = n / SAMPLE_RATE
    if front_end is None:
        total = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * noise_sigma
        noise_power = 2 * noise_sigma ** 2
    else:
        total, noise_power = front_end.noise(rng, count, noise_sigma)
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
            sec = secondary_code(code, memory.scode)
            if front_end is None:
                chip_index = np.floor(position).astype(np.int64)
                value = _chip_signs(component, chips, sec, chip_index)
                if code.boc:
                    half = (position - np.floor(position)) >= 0.5
                    value = value * np.where(half, -1.0, 1.0)
            else:
                value = _shaped_code(front_end, component, chips, sec, position, signal.chip_rate)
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
