"""Filtered correlation peak, double-delta and early-minus-late curves, and two-path dumps."""

import math

import numpy as np

SAMPLE_RATE = 56.25e6
CHIP_RATE = 10.23e6
CHIPS_PER_SAMPLE = CHIP_RATE / SAMPLE_RATE
NYQUIST_CHIPS = SAMPLE_RATE / 2 / CHIP_RATE

FILTER_COUNT = 31
FILTER_CUTOFF = 12e6
Q15 = 32768

# Smallest usable double-delta spacing with this filter, taps 0 to 4, in 1/64 chip
TAP_OFFSETS = (-24, -12, 0, 12, 24)


def filter_taps(count=FILTER_COUNT, cutoff=FILTER_CUTOFF):
    """Hamming-windowed sinc low-pass at the sample rate, odd length, unit DC gain."""
    k = np.arange(count) - (count - 1) / 2
    ratio = 2 * cutoff / SAMPLE_RATE
    taps = ratio * np.sinc(ratio * k) * np.hamming(count)
    return taps / taps.sum()


def response(taps, frequency):
    """Zero-phase frequency response of the centred filter at `frequency` (Hz)."""
    k = np.arange(len(taps)) - (len(taps) - 1) / 2
    frequency = np.atleast_1d(np.asarray(frequency, dtype=float))
    return np.cos(2 * np.pi * np.outer(frequency, k) / SAMPLE_RATE) @ taps


def _simpson(count):
    weights = np.ones(count)
    weights[1:-1:2] = 4
    weights[2:-1:2] = 2
    return weights / 3


class Peak:
    """Correlation of the filtered signal with the hard replica, in chips of offset.

    taps=None gives the unfiltered triangle. With taps, the front end is an ideal
    anti-alias filter at half the sample rate followed by the FIR, so the peak is
    the integral of H(f) sinc^2(f) cos(2 pi f x) over the Nyquist band (f in chip rates).
    """

    def __init__(self, taps=None, span=4.0, step=1.0 / 1024, points=2001):
        self.taps = None if taps is None else np.asarray(taps, dtype=float)
        if self.taps is None:
            return
        freq = np.linspace(0.0, NYQUIST_CHIPS, points)
        self._freq = freq
        self._weight = 2 * response(self.taps, freq * CHIP_RATE) * np.sinc(freq) ** 2 \
            * _simpson(points) * (freq[1] - freq[0])
        self.grid = np.arange(-span, span + step / 2, step)
        self.table = self.exact(self.grid)

    def exact(self, x):
        """The peak by direct integration, without the table."""
        x = np.atleast_1d(np.asarray(x, dtype=float))
        if self.taps is None:
            return np.maximum(0.0, 1.0 - np.abs(x))
        out = np.empty(len(x))
        for start in range(0, len(x), 2048):
            part = x[start:start + 2048]
            out[start:start + 2048] = np.cos(2 * np.pi * np.outer(part, self._freq)) @ self._weight
        return out

    def __call__(self, x):
        x = np.asarray(x, dtype=float)
        if self.taps is None:
            return np.maximum(0.0, 1.0 - np.abs(x))
        return np.interp(x, self.grid, self.table, left=0.0, right=0.0)


def noise_correlation(delta, taps=None):
    """Correlation of the noise of two taps `delta` chips apart, relative to white noise
    through no filter. The replica is the sampled hard code, so its images are kept."""
    delta = np.asarray(delta, dtype=float)
    if taps is None:
        return np.maximum(0.0, 1.0 - np.abs(delta))
    taps = np.asarray(taps, dtype=float)
    auto = np.correlate(taps, taps, mode="full")
    lag = np.arange(len(auto)) - (len(taps) - 1)
    shifted = delta.reshape(-1, 1) + lag[None, :] * CHIPS_PER_SAMPLE
    return (np.maximum(0.0, 1.0 - np.abs(shifted)) * auto).sum(axis=1).reshape(delta.shape)


def noise_root(offsets, taps=None):
    """Matrix M with M M^T the tap noise correlation; eigh copes with coincident taps."""
    offsets = np.asarray(offsets, dtype=float)
    covariance = noise_correlation(offsets[:, None] - offsets[None, :], taps)
    eigen, vectors = np.linalg.eigh(covariance)
    return vectors * np.sqrt(np.maximum(eigen, 0.0))


def tap_values(peak, offsets, tau, reflection=None):
    """Complex tap correlations for replica offsets (chips) at code error tau.

    tau is positive when the replica lags. reflection = (amplitude, delay in chips,
    phase in cycles), relative to the direct path.
    """
    offsets = np.asarray(offsets, dtype=float)
    tau = np.asarray(tau, dtype=float)
    position = offsets[..., None] - tau[None, ...] if tau.ndim else offsets - tau
    value = peak(position).astype(complex)
    if reflection is not None:
        amplitude, delay, phase = reflection
        value = value + amplitude * np.exp(2j * np.pi * phase) * peak(position + delay)
    return value


def eml(peak, tau, spacing, reflection=None):
    """Normalized early-minus-late, taps at -spacing and +spacing (chips)."""
    early, late = np.abs(tap_values(peak, [-spacing, spacing], np.atleast_1d(tau), reflection))
    total = early + late
    return np.where(total > 0, (late - early) / np.where(total > 0, total, 1.0), 0.0)


def double_delta(peak, tau, inner, outer=None, reflection=None):
    """Double-delta with the denominator 2(|E1| + |L1|) + |E2| + |L2|."""
    outer = 2 * inner if outer is None else outer
    early, late, early2, late2 = np.abs(tap_values(peak, [-inner, inner, -outer, outer],
                                                   np.atleast_1d(tau), reflection))
    numerator = 2 * (late - early) - (late2 - early2)
    denominator = 2 * (late + early) + late2 + early2
    return np.where(denominator > 0, numerator / np.where(denominator > 0, denominator, 1.0), 0.0)


def curve(mode, peak, tau, inner, outer=None, reflection=None):
    if mode == "eml":
        return eml(peak, tau, inner, reflection)
    return double_delta(peak, tau, inner, outer, reflection)


def slope(mode, peak, inner, outer=None, step=1.0 / 4096):
    """Slope at zero error in Q1.15 units of eC per chip."""
    values = curve(mode, peak, [-step, step], inner, outer)
    return (values[1] - values[0]) / (2 * step) * Q15


def linear_range(mode, peak, inner, outer=None, tolerance=0.1, step=1.0 / 1024):
    """Largest error (chips) up to which the curve stays within `tolerance` of its
    slope line, searched outward from zero on both sides; the smaller side is returned."""
    gain = slope(mode, peak, inner, outer) / Q15
    limit = []
    for sign in (1, -1):
        tau = sign * np.arange(1, int(2.0 / step)) * step
        values = curve(mode, peak, tau, inner, outer)
        bad = np.abs(values - gain * tau) > tolerance * np.abs(gain * tau)
        index = np.argmax(bad) if bad.any() else len(tau)
        limit.append(index * step)
    return min(limit)


def _bisect(function, low, high, value_low, iterations=60):
    for _ in range(iterations):
        middle = 0.5 * (low + high)
        value = function(middle)
        if (value > 0) == (value_low > 0):
            low, value_low = middle, value
        else:
            high = middle
    return 0.5 * (low + high)


def tracking_point(mode, peak, inner, outer=None, reflection=None, search=0.5, step=1.0 / 512, start=0.0):
    """Zero crossing of the curve nearest `start`, with a positive slope, in chips."""
    def function(tau):
        return float(curve(mode, peak, [tau], inner, outer, reflection)[0])

    grid = start + np.arange(-search, search + step / 2, step)
    values = curve(mode, peak, grid, inner, outer, reflection)
    rising = np.nonzero((values[:-1] <= 0) & (values[1:] > 0))[0]
    if len(rising) == 0:
        return math.nan
    centres = 0.5 * (grid[rising] + grid[rising + 1])
    index = rising[np.argmin(np.abs(centres - start))]
    if values[index] == 0:
        return float(grid[index])
    return _bisect(function, grid[index], grid[index + 1], values[index])


def envelope(mode, peak, inner, outer=None, delays=None, amplitude=0.5, phase=0.0):
    """Steady-state code error (chips) against reflection delay (chips)."""
    delays = np.arange(0, 97) / 64 if delays is None else np.asarray(delays, dtype=float)
    return np.array([tracking_point(mode, peak, inner, outer, (amplitude, delay, phase)) for delay in delays])


def open_loop_noise(mode, peak, inner, outer=None, cn0=45.0, integration=1e-3, reflection=None, tau=0.0,
                    draws=200000, seed=1):
    """Noise of the float discriminator at error tau: its standard deviation, the code
    error it implies per update (chips) and the shift of the mean zero crossing (chips)
    that magnitude detection of noisy taps causes at this C/N0."""
    outer = 2 * inner if outer is None else outer
    offsets = [-inner, inner, -outer, outer]
    rng = np.random.default_rng(seed)
    signal = tap_values(peak, offsets, tau, reflection)
    sigma = 1.0 / math.sqrt(2 * 10 ** (cn0 / 10) * integration)
    root = noise_root(offsets, peak.taps)
    noise = sigma * (root @ rng.standard_normal((len(offsets), draws))
                     + 1j * (root @ rng.standard_normal((len(offsets), draws))))
    early, late, early2, late2 = np.abs(signal[:, None] + noise)
    if mode == "eml":
        values = (late - early) / (late + early)
    else:
        values = (2 * (late - early) - (late2 - early2)) / (2 * (late + early) + late2 + early2)
    step = 1.0 / 4096
    edges = curve(mode, peak, [tau - step, tau + step], inner, outer, reflection)
    gain = (edges[1] - edges[0]) / (2 * step)
    clean = float(curve(mode, peak, [tau], inner, outer, reflection)[0])
    deviation = float(np.std(values))
    return deviation, deviation / gain, -(float(np.mean(values)) - clean) / gain


def tap_offsets(steps=TAP_OFFSETS):
    """Tap offsets in chips from offsets in 1/64 chip."""
    return [step / 64 for step in steps]


def two_path_dump(rng, code_error, phase_error, offsets, peak, amplitude=2 ** 20, reflection=None,
                  cn0=None, integration=1e-3, integer=True, rotation=None):
    """Seven accumulators of one dump: five pilot taps at `offsets` (chips), data prompt, pilot prompt.

    The prompts read the code at offset 0 and share one noise draw, as the jitter case of
    the loop bench does. `amplitude` is the unfiltered peak, so a filtered direct path on
    the prompt reads amplitude * peak(0). Noise has the covariance of the taps' noise
    correlation at `cn0` (dB-Hz) over `integration` seconds. `rotation`, when given, replaces
    exp(2j pi phase_error) by the carrier's mean rotation over the dump, which is below 1
    when the phase moves during it.
    """
    offsets = np.concatenate([np.asarray(offsets, dtype=float), [0.0]])
    if rotation is None:
        rotation = np.exp(2j * np.pi * phase_error)
    value = amplitude * rotation * tap_values(peak, offsets, code_error, reflection)
    if cn0 is not None:
        snr = 10 ** (cn0 / 10) * integration
        sigma = amplitude / math.sqrt(2 * snr)
        draw = rng.standard_normal((2, len(offsets)))
        root = noise_root(offsets, peak.taps)
        value = value + sigma * (root @ draw[0] + 1j * (root @ draw[1]))
    values = list(value[:5]) + [value[5], value[5]]
    if not integer:
        return values
    return [(_clip32(v.real), _clip32(v.imag)) for v in values]


def _clip32(value):
    return int(max(-(1 << 31), min((1 << 31) - 1, round(value))))
