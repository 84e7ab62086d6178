"""Acquisition model: floating-point surfaces against the correlation definition and the review cases."""

import numpy as np

from jndmodel import acq, codes

L5_CHIPS = 10230


def e5b_chips(length):
    return codes.lfsr_code(codes.e5b_like(0x0A5F, 0x1C3B, code_len=length))


def test_fft_surface_matches_definition():
    size, segments = 4096, 3
    period = size // 2
    chips = e5b_chips(1023)
    rate = 1023 / period
    snapshot = acq.point_signal(chips, rate, 311.25, 3.1 / size, acq.points_needed(size, segments),
                                amplitude=1.0, noise_sigma=2.0, seed=4)
    replica = acq.replica_points(chips, rate, period)
    cells = [acq.Cell(0.0, 0), acq.Cell(0.37 / size, 3), acq.Cell(-0.25 / size, -2)]
    power = acq.surface(snapshot, replica, size, cells, segments)
    rng = np.random.default_rng(1)
    for row, cell in enumerate(cells):
        for lag in [0, period - 1] + rng.integers(0, period, 4).tolist():
            expected = sum(abs(acq.direct_correlation(snapshot, replica, size, cell, start, lag)) ** 2
                           for start, _ in acq.segment_slices(size, segments))
            assert np.isclose(power[row, lag], expected, rtol=1e-9)


def test_one_period_surface_matches_circular_definition():
    size, segments = 4096, 2
    chips = e5b_chips(1023)
    rate = 1023 / size
    snapshot = acq.point_signal(chips, rate, 40.0, 1.5 / size, size * segments, noise_sigma=1.0, seed=5)
    replica = acq.replica_points(chips, rate, size)
    cell = acq.Cell(0.5 / size, 1)
    power = acq.surface(snapshot, replica, size, [cell], segments, two_period=False)
    for lag in (0, 17, size - 1):
        expected = sum(abs(acq.direct_correlation(snapshot, replica, size, cell, start, lag)) ** 2
                       for start, _ in acq.segment_slices(size, segments, two_period=False))
        assert np.isclose(power[0, lag], expected, rtol=1e-9)


def test_noiseless_peak_at_true_lag_and_cell():
    size, segments = 8192, 2
    period = size // 2
    chips = e5b_chips(2046)
    rate = 2046 / period
    lag = 1234
    cells = acq.cell_grid(-0.5 / size, 0.25 / size, 5, coarse_start=-4, coarse_step=2, coarse_count=5)
    true_cell = 17
    doppler = cells[true_cell].cycles_per_point(size)
    snapshot = acq.point_signal(chips, rate, len(chips) - rate * lag, doppler, acq.points_needed(size, segments),
                                phase=0.7)
    power = acq.surface(snapshot, acq.replica_points(chips, rate, period), size, cells, segments)
    peaks = acq.find_peaks(power, zone=3)
    assert (peaks.cell, peaks.lag) == (true_cell, lag)
    # A full-period match of a +1/-1 replica gives (period)^2 per segment
    assert np.isclose(peaks.peak, segments * period ** 2, rtol=1e-3)
    assert peaks.ratio_db > 10


def test_second_peak_is_outside_the_zone_and_wraps():
    power = np.zeros((3, 100))
    power[1, 1] = 50.0
    power[1, 99] = 40.0   # two lags away around the end of the range
    power[1, 2] = 45.0
    power[1, 60] = 10.0
    power[2, 30] = 30.0   # another cell never gives the second peak
    peaks = acq.find_peaks(power, zone=2)
    assert (peaks.cell, peaks.lag, peaks.second_lag, peaks.second) == (1, 1, 60, 10.0)
    peaks = acq.find_peaks(power, zone=2, circular=False)
    assert (peaks.second_lag, peaks.second) == (99, 40.0)
    peaks = acq.find_peaks(power, zone=0)
    assert (peaks.second_lag, peaks.second) == (2, 45.0)


def dr15_snapshot(points, noise_sigma, seed):
    """L5-style code with NH10, the snapshot starting halfway through secondary chip 5."""
    chips = codes.lfsr_code(codes.l5_like(0x0155))
    period = 16384
    rate = L5_CHIPS / period
    doppler_hz = 1500.0
    point_rate = period * 1000.0
    snapshot = acq.point_signal(chips, rate, L5_CHIPS / 2, doppler_hz / point_rate, points, amplitude=1.0,
                                secondary=codes.NH10, secondary_chip0=5, noise_sigma=noise_sigma, seed=seed)
    return chips, rate, period, point_rate, doppler_hz, snapshot


def test_dr15_two_period_segments_find_true_doppler():
    size, segments = 32768, 4
    period = size // 2
    chips, rate, period, point_rate, doppler_hz, snapshot = dr15_snapshot(
        acq.points_needed(size, segments), noise_sigma=16.0, seed=15)
    step_hz = 250.0
    cells = acq.cell_grid(0.0, step_hz / point_rate, 13)
    power = acq.surface(snapshot, acq.replica_points(chips, rate, period), size, cells, segments)
    peaks = acq.find_peaks(power, zone=4)
    assert peaks.cell * step_hz == doppler_hz
    # The code epoch begins half a period into the snapshot
    assert abs(peaks.lag - period // 2) <= 1
    assert peaks.ratio_db > 6


def test_dr15_one_period_segments_miss_true_doppler():
    size, segments = 16384, 4
    chips, rate, period, point_rate, doppler_hz, snapshot = dr15_snapshot(
        acq.points_needed(size, segments, two_period=False), noise_sigma=16.0, seed=15)
    step_hz = 250.0
    cells = acq.cell_grid(0.0, step_hz / point_rate, 13)
    power = acq.surface(snapshot, acq.replica_points(chips, rate, size), size, cells, segments, two_period=False)
    peaks = acq.find_peaks(power, zone=4)
    found_hz = peaks.cell * step_hz
    # The reversal in the middle of every segment cancels the true cell, and side cells near 750 Hz away win
    assert abs(found_hz - doppler_hz) in (500.0, 750.0, 1000.0)
    true_row = int(doppler_hz / step_hz)
    assert power[true_row].max() < 0.25 * peaks.peak
