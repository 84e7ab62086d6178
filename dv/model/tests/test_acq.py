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


# Bit-accurate parts against scalar readings of the specification
from jndmodel import defs, lo, regs  # noqa: E402
from jndmodel.acqrun import Cache  # noqa: E402


def make_request(**fields):
    """A Request from named fields (register names without the ACQ_ prefix, and cfg fields)."""
    cfg = ((fields.pop("input", 0) << defs.ACFG_INPUT_LSB) | (fields.pop("quant", 0) << defs.ACFG_QUANT_LSB)
           | (fields.pop("log2n", 12) << defs.ACFG_LOG2N_LSB) | (fields.pop("segments", 1) << defs.ACFG_SEGMENTS_LSB)
           | (int(fields.pop("boc", False)) << defs.ACFG_BOC) | (int(fields.pop("memory", False)) << defs.ACFG_MEM))
    words = {regs.ACQ_CFG: cfg}
    for name, value in fields.items():
        words[getattr(regs, "ACQ_" + name.upper())] = value & 0xFFFFFFFF
    return acq.Request(words)


def scalar_resample(cond_i, cond_q, stamp, rate, shift, points):
    phi, acc_i, acc_q, out = 0, 0, 0, []
    n = stamp
    while len(out) < points:
        acc_i += int(cond_i[n])
        acc_q += int(cond_q[n])
        phi += rate
        if phi >= 1 << 31:
            phi -= 1 << 31
            half = (1 << (shift - 1)) if shift else 0
            out.append((min(7, max(-8, (acc_i + half) // (1 << shift))), min(7, max(-8, (acc_q + half) // (1 << shift)))))
            acc_i = acc_q = 0
        n += 1
    return out


def test_resampler_follows_the_phase_accumulator():
    rng = np.random.default_rng(3)
    cond_i = rng.integers(-32, 32, 5000)
    cond_q = rng.integers(-32, 32, 5000)
    for rate, shift in ((1 << 31, 3), (625499948, 4), (1 << 27, 6), (0x6ABCDEF1, 0), (0x7FFFFFFF, 5)):
        point_i, point_q = acq.resample(cond_i, cond_q, 17, rate, shift, 250)
        assert list(zip(point_i.tolist(), point_q.tolist())) == scalar_resample(cond_i, cond_q, 17, rate, shift, 250)


def test_replica_follows_the_code_nco():
    code = codes.e5b_like(0x1234, 0x0F0F, code_len=37)
    chips = codes.lfsr_code(code)
    for rate, boc in ((int(0.61 * (1 << 30)), False), (int(1.7 * (1 << 30)), True), (0x9000_0000, False)):
        request = make_request(log2n=12, boc=boc, code_len=37, a_taps=code.a_taps, b_taps=code.b_taps,
                               a_init=code.a_init, b_init=code.b_init, code_gen=(14 | (14 << 8)), code_rate=rate)
        values = acq.replica(request, [0] * defs.MCODE_DEPTH)
        chip, fraction, expected = 0, 0, []
        step = 4 * min(rate, 0x7FFFFFFF)
        for _ in range(2048):
            value = 1 - 2 * int(chips[chip])
            if boc:
                value *= 1 - 2 * (fraction >> 31)
            expected.append(value)
            fraction += step
            chip = (chip + (fraction >> 32)) % 37
            fraction &= 0xFFFFFFFF
        assert values.tolist() == expected


def test_replica_of_a_memory_code_wraps_the_ram():
    mcode = [int(w) for w in np.random.default_rng(8).integers(0, 1 << 63, defs.MCODE_DEPTH, dtype=np.int64)]
    request = make_request(log2n=12, memory=True, code_len=200, a_taps=1022, code_rate=1 << 30)
    values = acq.replica(request, mcode)
    for n in (0, 63, 64, 127, 128, 199, 200, 2047):
        chip = n % 200
        word = mcode[(1022 + chip // 64) % defs.MCODE_DEPTH]
        assert values[n] == 1 - 2 * ((word >> (chip % 64)) & 1)


def test_exact_surface_matches_the_definition():
    size, segments = 4096, 2
    rng = np.random.default_rng(11)
    point_i = rng.integers(-8, 8, 3 * size // 2)
    point_q = rng.integers(-8, 8, 3 * size // 2)
    values = rng.choice([-1, 1], size // 2)
    request = make_request(log2n=12, segments=segments, fine_start=0x0123_4567, fine_step=-0x0040_0000,
                           coarse=(5 & 0xFFFF) | ((-7 & 0xFFFF) << 16), cells=2 | (3 << 16))
    power = acq.exact_surface(point_i, point_q, values, request)
    assert power.shape == (6, size // 2)
    for row, (_, fine, shift) in enumerate(request.cells):
        for tau in (0, 1, 777, size // 2 - 1):
            total = 0.0
            for segment in range(segments):
                w = []
                for m in range(size):
                    k = ((m * fine) & 0xFFFFFFFF) >> 27
                    xi = int(point_i[segment * size // 2 + m])
                    xq = int(point_q[segment * size // 2 + m])
                    w.append(complex(xi * lo.COS[k] + xq * lo.SIN[k], xq * lo.COS[k] - xi * lo.SIN[k]))
                n = np.arange(size // 2)
                y = np.sum(np.array(w)[n + tau] * values * np.exp(-2j * np.pi * shift * n / size))
                total += abs(y) ** 2
            assert np.isclose(power[row, tau], total / 2 ** (2 * 12 - 19), rtol=1e-9)


def test_search_rules_first_larger_cell_and_circular_zone():
    request = make_request(log2n=12, cells=3 | (1 << 16), peak=(2 << 12) | (3 << 16))
    power = np.zeros((3, 10))
    power[0, 4] = 100.0
    power[1, 2] = 100.0      # equal to cell 0: the earlier cell wins
    power[2, 6] = 99.0
    power[0, 8] = 30.0       # circular distance 4 from lag 4, outside the zone of 3
    power[0, 1] = 60.0       # distance 3, inside
    result = acq.search(power, request)
    assert (result.cell, result.lag, result.second) == (0, 4, 30.0)
    assert result.found      # 100 * 4096 >= 8192 * 30
    request = make_request(log2n=12, cells=3 | (1 << 16), peak=(4 << 12) | (3 << 16))
    assert not acq.search(power, request).found


def test_handoff_puts_the_code_epoch_on_the_signal():
    """Rates and start words from a found cell follow the signal that the satellite sends."""
    # E5b at N = 32,768 with the specification's example constants
    request = make_request(log2n=15, segments=1, rate=625499948, ho_margin=200000, ho_spp=57600000, ho_offset=0,
                           ho_period_lo=0xBA00_0000, ho_period_hi=0xDB, ho_period_k=-171777921,
                           ho_inv_period=78187493, ho_code_base=int(round(10.23e6 / 56.25e6 * (1 << 30))),
                           ho_code_k=582368447)
    stamp = 1000
    for shift, fine, lag in ((3, 0, 5000), (-40, 0x0100_0000, 16383), (0, 0, 0)):
        result = acq.handoff(request, stamp, fine, shift, lag)
        doppler_hz = (shift / 32768 + acq.signed(fine, 32) / 2 ** 32) * 16384e3
        assert abs(acq.signed(result.carr_rate, 48) / 2 ** 48 * 56.25e6 - doppler_hz) < 1e-3
        chips_per_sample = 10.23e6 * (1 + doppler_hz / 1207.14e6) / 56.25e6
        assert abs(result.code_rate / 2 ** 30 - chips_per_sample) < 2e-9
        period = 10230 / chips_per_sample
        assert abs(result.period / 2 ** 24 - period) < 1e-3
        epoch = lag * 56250 / 16384
        # the epoch chosen is a whole number of periods after the one found, and the first at the margin
        periods = (result.epoch_time / 2 ** 24 - epoch) / period
        assert abs(periods - round(periods)) < 1e-4
        assert result.epoch_time >= 200000 * 2 ** 24 > result.epoch_time - result.period
        assert result.start_sample == stamp + -(-result.epoch_time // 2 ** 24)
        delay = result.start_offset - result.epoch_time / 2 ** 24
        assert abs(result.start_frac / 2 ** 32 - delay * result.code_rate / 2 ** 30) < 1e-6


def test_record_fields_round_trip():
    request = make_request(input=3, log2n=13, segments=5, ho_ctrl=(1 << defs.AHO_EN) | 42)
    search = acq.Search(4, 2, 0, -17, 1234, float(3 << 33), 12345.0, True, 9.0, 9.0, 9.0)
    ho = acq.Handoff(0, 0, 0, 0, 0, 0x1234_5678_9ABC, 0)
    expected = acq.expected_record(request, 0x1_0007, defs.ACQ_FOUND, stamp=0xABCDEF, cached=True, result=search,
                                   ho=ho)
    value = 0
    for name, (lsb, width) in {n: (l, w) for l, w, n in acq.RECORD_FIELDS}.items():
        field_value = expected.fields[name] & ((1 << width) - 1)
        value |= field_value << lsb
    shift = expected.fields["value shift"]
    assert shift == 3
    value |= (int(search.peak) >> shift) << defs.AREC_PEAK_LSB
    value |= (int(search.second) >> shift) << defs.AREC_SECOND_LSB
    words = [(value >> (64 * k)) & (2 ** 64 - 1) for k in range(4)]
    diffs, figures = acq.compare_record(expected, words)
    assert diffs == [] and abs(figures["peak"]) < 1e-6
    assert acq.unpack_record(words)["coarse shift"] == -17
    words[3] ^= 1 << 62
    diffs, _ = acq.compare_record(expected, words)
    assert any("lag" in d for d in diffs)


def test_cache_slots_replace_and_drop_memory_codes():
    cache = Cache(15)
    small = [make_request(log2n=12, code_len=100 + k) for k in range(3)]
    memory = make_request(log2n=13, memory=True, code_len=64)
    large = make_request(log2n=15, code_len=500)
    for request in small:
        cache.insert(request)
    assert cache.register() & 0xFF == 0b111 and cache.pointer == 3
    cache.insert(memory)            # rounded up to regions 4 and 5
    assert cache.register() == 0b110111 | (0b110000 << 8)
    assert cache.lookup(small[1]) and cache.lookup(memory)
    cache.drop_memory()
    assert not cache.lookup(memory) and cache.register() == 0b111
    cache.insert(large)             # pointer 6 rounds up to 8, wrapped to 0: every region
    assert not cache.lookup(small[0]) and cache.lookup(large) and cache.register() == 0xFF
