"""Acquisition: floating-point search surfaces with NumPy's FFT, and test signals at the point rate."""

from dataclasses import dataclass

import numpy as np


@dataclass(frozen=True)
class Cell:
    """One Doppler cell: fine NCO frequency in cycles per point and coarse shift in bins of the segment."""

    fine: float
    coarse: int = 0

    def cycles_per_point(self, size):
        return self.fine + self.coarse / size


def segment_slices(size, segments, two_period=True):
    """Start and length of each segment. Two-period segments step by half their length."""
    step = size // 2 if two_period else size
    return [(index * step, size) for index in range(segments)]


def points_needed(size, segments, two_period=True):
    start, length = segment_slices(size, segments, two_period)[-1]
    return start + length


def replica_spectrum(replica, size, two_period=True):
    """FFT of the replica, zero-padded over the second period when segments span two periods."""
    replica = np.asarray(replica, dtype=np.complex128)
    period = size // 2 if two_period else size
    if len(replica) != period:
        raise ValueError(f"replica has {len(replica)} points, expected {period}")
    padded = np.zeros(size, dtype=np.complex128)
    padded[:period] = replica
    return np.fft.fft(padded)


def surface(snapshot, replica, size, cells, segments, two_period=True):
    """Noncoherent surface, one row per cell and one column per searched lag.

    Entry [c, t] is the sum over segments s of |sum over n of y_s[n + t] * conj(r[n])|^2, where y_s is
    segment s mixed down by the cell's fine frequency (phase counted from the segment start) and by its
    coarse shift, and r is the replica. With two-period segments the replica covers the first half and
    lags 0 to size/2 - 1 are searched, so no lag wraps around the segment. A one-period segment is
    correlated circularly over all its lags, which is the plan that the two-period rule replaced.
    """
    snapshot = np.asarray(snapshot, dtype=np.complex128)
    spectrum_conj = np.conj(replica_spectrum(replica, size, two_period))
    lags = size // 2 if two_period else size
    index = np.arange(size)
    result = np.zeros((len(cells), lags))
    for row, cell in enumerate(cells):
        mixer = np.exp(-2j * np.pi * cell.fine * index)
        for start, length in segment_slices(size, segments, two_period):
            piece = snapshot[start:start + length]
            if len(piece) != length:
                raise ValueError(f"snapshot of {len(snapshot)} points is too short for {segments} segments")
            spectrum = np.fft.fft(piece * mixer)
            rotated = np.roll(spectrum, -cell.coarse)
            correlation = np.fft.ifft(rotated * spectrum_conj)
            result[row] += np.abs(correlation[:lags]) ** 2
    return result


def direct_correlation(snapshot, replica, size, cell, segment_start, lag):
    """One complex correlation value by the definition, without an FFT (for the self-tests)."""
    period = len(replica)
    position = (np.arange(period) + lag) % size
    piece = np.asarray(snapshot[segment_start:segment_start + size], dtype=np.complex128)
    mixed = piece[position] * np.exp(-2j * np.pi * cell.cycles_per_point(size) * position)
    return np.sum(mixed * np.conj(np.asarray(replica, dtype=np.complex128)))


@dataclass
class Peaks:
    cell: int
    lag: int
    peak: float
    second: float
    second_lag: int

    @property
    def ratio_db(self):
        if self.second <= 0:
            return np.inf
        return 10 * np.log10(self.peak / self.second)


def excluded(lags, centre, zone, circular=True):
    """Lags within `zone` of `centre`, counted around the searched range when circular."""
    distance = np.abs(np.arange(lags) - centre)
    if circular:
        distance = np.minimum(distance, lags - distance)
    return distance <= zone


def find_peaks(power, zone, circular=True):
    """Largest entry of the surface, and the largest entry of its row outside the exclusion zone.

    Ties go to the first cell, then the lowest lag, as np.argmax takes them.
    """
    flat = int(np.argmax(power))
    cell, lag = divmod(flat, power.shape[1])
    row = power[cell].copy()
    row[excluded(power.shape[1], lag, zone, circular)] = -np.inf
    second_lag = int(np.argmax(row))
    second = float(row[second_lag]) if np.isfinite(row[second_lag]) else 0.0
    return Peaks(cell, lag, float(power[cell, lag]), second, second_lag)


def cell_grid(fine_start, fine_step, fine_count, coarse_start=0, coarse_step=0, coarse_count=1):
    """Cells with the coarse shift in the outer loop and the fine frequency in the inner loop."""
    return [Cell(fine_start + f * fine_step, coarse_start + c * coarse_step)
            for c in range(coarse_count) for f in range(fine_count)]


# Test signals at the point rate
def code_samples(chips, chip_rate, chip0, count, boc=False):
    """Chip values (+1 or -1) of a repeating primary code sampled at `count` points."""
    position = chip0 + chip_rate * np.arange(count, dtype=np.float64)
    chip_index = np.floor(position).astype(np.int64)
    values = 1.0 - 2.0 * np.asarray(chips, dtype=np.float64)[np.mod(chip_index, len(chips))]
    if boc:
        values = values * np.where(position - np.floor(position) >= 0.5, -1.0, 1.0)
    return values, np.floor_divide(chip_index, len(chips))


def point_signal(chips, chip_rate, chip0, doppler, count, amplitude=1.0, phase=0.0, secondary=None,
                 secondary_chip0=0, noise_sigma=0.0, seed=0):
    """Complex signal at the point rate: code with secondary chips, carrier, and Gaussian noise.

    chip_rate: chips per point. chip0: code position at point 0. doppler: cycles per point.
    secondary_chip0: secondary chip in force during primary epoch 0. noise_sigma per rail.
    """
    values, epoch = code_samples(chips, chip_rate, chip0, count)
    if secondary is not None:
        secondary = np.asarray(secondary, dtype=np.float64)
        values = values * (1.0 - 2.0 * secondary[np.mod(epoch + secondary_chip0, len(secondary))])
    carrier = np.exp(1j * (2 * np.pi * doppler * np.arange(count) + phase))
    signal = amplitude * values * carrier
    if noise_sigma:
        rng = np.random.default_rng(seed)
        signal = signal + noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return signal


def replica_points(chips, chip_rate, period, boc=False):
    """One period of the replica at the point rate, from chip 0 of the code."""
    values, _ = code_samples(chips, chip_rate, 0.0, period, boc)
    return values
