"""Filtered peak, discriminator curves, envelope and two-path dumps against independent computations."""

import math

import numpy as np
import pytest

from jndmodel import codes, context, defs, engine, multipath, siggen
from jndmodel.cond import CondSamples

RATE = 10.23e6 / siggen.SAMPLE_RATE
# At the nominal rate the sample phases repeat every 1,875 samples. A code Doppler of
# 4 ppm (about 5 kHz at E5b) spreads them, so an average over samples is close to the
# integral over chip phase. What is left over four epochs of a 10,230-chip code is
# below 5e-4, against 0.01 for a peak misplaced by 1/64 chip.
MOVING = RATE * (1 + 4e-6)
SPREAD = 5e-4
INNER = 12 / 64
EPOCH = 56250


@pytest.fixture(scope="module")
def taps():
    return multipath.filter_taps()


@pytest.fixture(scope="module")
def peak(taps):
    return multipath.Peak(taps)


@pytest.fixture(scope="module")
def front_end(taps):
    return siggen.FrontEnd(taps)


@pytest.fixture(scope="module")
def code():
    return codes.e5b_like(0x123, 0x2345, code_len=10230)


def replica(code, position):
    chips = codes.CodeCache().primary(code, codes.CodeMemory()).astype(np.int64)
    index = np.floor(position).astype(np.int64)
    return 1.0 - 2.0 * chips[np.mod(index, code.code_len)]


def code_peak(code, peak, x):
    """Peak of this code rather than of a random one: its own autocorrelation near lag 0
    weights the random-code peak at whole-chip shifts."""
    signs = replica(code, np.arange(code.code_len))
    total = 0.0
    for lag in range(-5, 6):
        total += np.mean(signs * np.roll(signs, -lag)) * peak(x - lag)
    return total


def correlate(values, code, position, offset):
    return np.mean(values * replica(code, position + offset))


# Filter

def test_filter_is_linear_phase_low_pass_with_unit_dc(taps):
    assert len(taps) % 2 == 1
    assert np.allclose(taps, taps[::-1])
    assert abs(taps.sum() - 1.0) < 1e-12
    gain = 20 * np.log10(np.abs(multipath.response(taps, [0.0, 10.23e6, 15e6, 20e6, 28.125e6])))
    assert abs(gain[0]) < 1e-9
    assert -1.0 < gain[1] < 0.0
    assert (gain[2:] < -40).all()


# Peak

def test_unfiltered_render_gives_the_triangle(code):
    signal = siggen.Signal([siggen.Component(code)], chip_rate=MOVING, chip0=0.37, amplitude=1.0)
    values = siggen.render([signal], 4 * EPOCH, noise_sigma=0.0).real
    position = 0.37 + MOVING * np.arange(4 * EPOCH)
    # Hard chips are not smoothed, so each chip edge moves the sum by one whole sample
    # at random: 3 sigma is 3 sqrt(edges) / samples.
    signs = replica(code, np.arange(code.code_len))
    edges = 4 * np.count_nonzero(signs != np.roll(signs, 1))
    limit = 3 * math.sqrt(edges) / (4 * EPOCH)
    for step in (0, 6, 24, 48, 64, 80, -40):
        measured = correlate(values, code, position, step / 64)
        assert abs(measured - code_peak(code, multipath.Peak(), step / 64)) < limit, step


def test_peak_table_matches_the_integral(peak):
    x = np.linspace(-2.0, 2.0, 4001) + 1.0 / 3000
    assert np.abs(peak(x) - peak.exact(x)).max() < 1e-5


def test_brick_wall_alone_keeps_the_power_below_nyquist():
    # H = 1 up to fs/2 leaves the triangle's spectrum below fs/2, whose share is
    # 2/pi * (Si(2 pi B) - sin^2(pi B)/(pi B)) at B = fs/2 in chip rates.
    band = multipath.NYQUIST_CHIPS
    u = np.linspace(1e-9, 2 * np.pi * band, 200001)
    integrand = np.sin(u) / u
    si = np.sum((integrand[1:] + integrand[:-1]) / 2 * np.diff(u))
    expected = 2 / np.pi * (si - np.sin(np.pi * band) ** 2 / (np.pi * band))
    assert abs(multipath.Peak([1.0])(0.0) - expected) < 1e-5


def test_rendered_filtered_code_matches_the_peak(code, peak, front_end):
    signal = siggen.Signal([siggen.Component(code)], chip_rate=MOVING, chip0=0.37, amplitude=1.0)
    values = siggen.render([signal], 4 * EPOCH, noise_sigma=0.0, front_end=front_end)
    position = 0.37 + MOVING * np.arange(4 * EPOCH)
    for step in (0, 3, 6, 12, 24, 48, 64, 96, -12, -40):
        offset = step / 64
        measured = correlate(values.real, code, position, offset)
        assert abs(measured - code_peak(code, peak, offset)) < SPREAD, step
        assert abs(values.imag).max() < 1e-12


def test_rendered_boc_prompt_matches_its_spectrum(front_end):
    # A 1.023 Mcps BOC(1,1) code, whose power spectrum is sinc^2(f/2) sin^2(pi f/2) in chip rates.
    boc = codes.e5b_like(0x0F1, 0x1111, code_len=1023, boc=True)
    rate = MOVING / 10
    signal = siggen.Signal([siggen.Component(boc)], chip_rate=rate, chip0=0.0, amplitude=1.0)
    values = siggen.render([signal], EPOCH, noise_sigma=0.0, front_end=front_end).real
    position = rate * np.arange(EPOCH)
    subcarrier = np.where(position - np.floor(position) >= 0.5, -1.0, 1.0)
    prompt = np.mean(values * replica(boc, position) * subcarrier)

    band = siggen.SAMPLE_RATE / 2 / (multipath.CHIP_RATE / 10)
    freq = np.linspace(-band, band, 400001)
    density = np.sinc(freq / 2) ** 2 * np.sin(np.pi * freq / 2) ** 2
    integrand = multipath.response(front_end.taps, freq * multipath.CHIP_RATE / 10) * density
    expected = np.sum((integrand[1:] + integrand[:-1]) / 2 * np.diff(freq))
    assert abs(prompt - expected) < 1e-3


def test_engine_taps_read_the_filtered_peak(code, peak, front_end):
    # Taps read the code at the exact offset even though the fraction they add to is cut to
    # 1/64 chip, because the offsets are whole 1/64 steps. At 66 dB-Hz over 50 ms a tap
    # ratio carries about 0.0017 of noise, and the 4-bit quantizer only scales the peak.
    epochs = 50
    count = EPOCH * (epochs + 1) + 200
    signal = siggen.Signal([siggen.Component(code)], chip_rate=RATE, chip0=0.0, cn0=66.0)
    values = siggen.render([signal], count, noise_sigma=2.0, seed=12, front_end=front_end)
    fe, _ = siggen.fe_input(values)
    samples = CondSamples.from_fe([fe] * 4, count + defs.FE_DELAY)
    steps = (-48, -12, 0, 12, 48)
    words = context.make_words(code, taps=steps, code_rate=siggen.code_rate_word(RATE), start_sample=defs.FE_DELAY)
    result = engine.ChannelSim(0, samples, codes.CodeMemory()).run(
        count + defs.FE_DELAY, [engine.Command(-100, "START", words)])
    total = np.sum([[complex(*acc) for acc in dump.acc] for dump in result.dumps], axis=0)
    assert len(result.dumps) >= epochs
    for index, step in enumerate(steps):
        expected = code_peak(code, peak, step / 64) / code_peak(code, peak, 0.0)
        assert abs((total[index] / total[6]).real - expected) < 0.006, step


def test_filtered_noise_sigma_and_tap_correlation(taps, front_end):
    rng = np.random.default_rng(4)
    count = 5625 * 1000
    noise, power = front_end.noise(rng, count, 2.0)
    assert abs(np.std(noise.real) / 2.0 - 1) < 0.005
    assert abs(power - 2 * 4.0 / np.sum(taps ** 2)) < 1e-9

    short = codes.e5b_like(0x0A5, 0x1234, code_len=1023)
    position = 0.21 + RATE * np.arange(count)
    offsets = np.array([0.0, INNER, 2 * INNER, 1.0])
    sums = np.array([(noise * replica(short, position + o)).reshape(1000, 5625).sum(axis=1) for o in offsets])
    rails = np.concatenate([sums.real, sums.imag], axis=1)
    raw_variance = power / 2
    expected = multipath.noise_correlation(offsets[:, None] - offsets[None, :], taps)
    measured = np.cov(rails) / (5625 * raw_variance)
    # 2,000 rail values give about 3% on a variance and 0.01 on a correlation near 1.
    assert np.abs(np.diag(measured) / np.diag(expected) - 1).max() < 0.1
    coefficient = measured / np.sqrt(np.outer(np.diag(measured), np.diag(measured)))
    expected_coefficient = expected / np.sqrt(np.outer(np.diag(expected), np.diag(expected)))
    assert np.abs(coefficient - expected_coefficient).max() < 0.05


def test_cn0_refers_to_the_passband(code, peak, front_end):
    signal = siggen.Signal([siggen.Component(code)], chip_rate=MOVING, chip0=0.0, cn0=50.0)
    both = siggen.render([signal], EPOCH, noise_sigma=2.0, seed=3, front_end=front_end)
    noise = siggen.render([], EPOCH, noise_sigma=2.0, seed=3, front_end=front_end)
    position = MOVING * np.arange(EPOCH)
    amplitude = correlate((both - noise).real, code, position, 0.0) / code_peak(code, peak, 0.0)
    expected = math.sqrt(1e5 * 2 * 4.0 / np.sum(front_end.taps ** 2) / siggen.SAMPLE_RATE)
    assert abs(amplitude / expected - 1) < 1e-3


def test_echo_renders_the_two_path_peak(code, peak, front_end):
    direct = siggen.Signal([siggen.Component(code)], chip_rate=MOVING, chip0=5.0, amplitude=1.0)
    delay, phase = 0.3, 0.5
    values = siggen.render([direct, siggen.echo(direct, 0.5, delay, phase)], 4 * EPOCH, noise_sigma=0.0,
                           front_end=front_end)
    position = 5.0 + MOVING * np.arange(4 * EPOCH)
    for offset in (-2 * INNER, -INNER, 0.0, INNER, 2 * INNER):
        measured = correlate(values.real, code, position, offset)
        expected = code_peak(code, peak, offset) - 0.5 * code_peak(code, peak, offset + delay)
        assert abs(measured - expected) < 1.5 * SPREAD, offset


# Discriminators

def test_triangle_slopes_have_their_closed_forms():
    triangle = multipath.Peak()
    for step in (2, 6, 12, 16, 24):
        d = step / 64
        assert abs(multipath.slope("eml", triangle, d) - 32768 / (1 - d)) < 1e-3 * 32768
        assert abs(multipath.slope("dd", triangle, d) - 2 * 32768 / (6 - 8 * d)) < 1e-3 * 32768


def test_curves_are_positive_when_the_replica_lags(peak):
    for mode in ("eml", "dd"):
        values = multipath.curve(mode, peak, [-0.05, 0.05], INNER)
        assert values[0] < 0 < values[1]


def test_double_delta_matches_the_integer_divide(peak):
    rng = np.random.default_rng(8)
    for tau in rng.uniform(-0.4, 0.4, 200):
        magnitudes = np.abs(multipath.tap_values(peak, [-INNER, INNER, -2 * INNER, 2 * INNER], tau,
                                                 (0.5, 0.4, 0.25)))
        a, b, c, d = (int(v * (1 << 26)) for v in magnitudes)
        numerator = 2 * (b - a) - (d - c)
        denominator = 2 * (b + a) + (d + c)
        assert abs(numerator) <= denominator
        quotient = min(abs(numerator) * (1 << 15) // denominator, 32767) * (1 if numerator >= 0 else -1)
        value = multipath.double_delta(peak, tau, INNER, reflection=(0.5, 0.4, 0.25))[0]
        assert abs(value * 32768 - quotient) <= 1.01


def test_filtered_double_delta_slope_falls_as_the_cube_of_spacing(peak):
    small = multipath.slope("dd", peak, 2 / 64)
    double = multipath.slope("dd", peak, 4 / 64)
    assert 7.0 < double / small < 9.0
    assert multipath.slope("dd", multipath.Peak(), 3 / 64) > 100 * multipath.slope("dd", peak, 3 / 64)


def test_linear_range_of_the_triangle_double_delta():
    # Triangle DD is exactly linear out to tau = d, then its slope halves.
    for step in (8, 12, 16):
        d = step / 64
        assert d - 1 / 1024 <= multipath.linear_range("dd", multipath.Peak(), d) <= 1.25 * d


# Envelope

def test_envelope_is_zero_without_delay(peak):
    for mode in ("eml", "dd"):
        for phase in (0.0, 0.5):
            assert abs(multipath.envelope(mode, peak, INNER, delays=[0.0], phase=phase)[0]) < 1e-12


def test_in_phase_lengthens_and_anti_phase_shortens(peak):
    delays = np.arange(1, 17) / 64
    for mode in ("eml", "dd"):
        assert (multipath.envelope(mode, peak, INNER, delays=delays, phase=0.0) > 0).all()
        assert (multipath.envelope(mode, peak, INNER, delays=delays, phase=0.5) < 0).all()


def test_triangle_envelope_closed_forms():
    triangle = multipath.Peak()
    # With every reflected tap on one flank, EML settles at +-alpha*d and double-delta at zero.
    assert abs(multipath.envelope("eml", triangle, INNER, delays=[0.5], phase=0.0)[0] - 0.5 * INNER) < 1e-9
    assert abs(multipath.envelope("eml", triangle, INNER, delays=[0.5], phase=0.5)[0] + 0.5 * INNER) < 1e-9
    for phase in (0.0, 0.5):
        assert abs(multipath.envelope("dd", triangle, INNER, delays=[0.5], phase=phase)[0]) < 1e-9
    # Beyond 1 + d the reflection misses every tap.
    assert multipath.envelope("eml", triangle, INNER, delays=[1.25], phase=0.5)[0] == pytest.approx(0.0, abs=1e-9)


def test_tap_offsets_are_symmetric_pairs():
    offsets = multipath.tap_offsets()
    assert offsets[2] == 0.0 and offsets[3] == -offsets[1] and offsets[4] == -offsets[0]
    assert offsets[4] == 2 * offsets[3]


def test_tracking_point_agrees_with_a_dense_scan(peak):
    reflection = (0.5, 0.45, 0.5)
    root = multipath.tracking_point("dd", peak, INNER, reflection=reflection)
    grid = np.arange(-0.3, 0.3, 1e-5)
    values = multipath.double_delta(peak, grid, INNER, reflection=reflection)
    crossings = grid[1:][(values[:-1] <= 0) & (values[1:] > 0)]
    assert abs(root - crossings[np.argmin(np.abs(crossings))]) < 2e-5


# Dumps

def test_dump_without_noise_follows_the_jitter_convention():
    offsets = [-1.0, -0.5, 0.0, 0.5, 1.0]
    tau, phase, amplitude = 0.13, 0.1, 1 << 20
    acc = multipath.two_path_dump(None, tau, phase, offsets, multipath.Peak(), amplitude=amplitude)
    rotation = np.exp(2j * np.pi * phase)
    for index, offset in enumerate(offsets + [0.0, 0.0]):
        value = amplitude * max(0.0, 1.0 - abs(tau - offset)) * rotation
        assert acc[index] == (round(value.real), round(value.imag))


def test_dump_takes_the_mean_rotation_of_a_moving_phase(peak):
    offsets = multipath.tap_offsets()
    phases = 0.1 + 0.2 * np.arange(1000) / 1000
    rotation = np.mean(np.exp(2j * np.pi * phases))
    acc = multipath.two_path_dump(None, 0.05, 0.0, offsets, peak, rotation=rotation, integer=False)
    still = multipath.two_path_dump(None, 0.05, 0.0, offsets, peak, integer=False)
    assert np.allclose(acc, [rotation * value for value in still], rtol=1e-12, atol=1e-6)
    assert abs(rotation) < 0.95


def test_dump_reflection_and_noise(taps, peak):
    offsets = [-2 * INNER, -INNER, 0.0, INNER, 2 * INNER]
    reflection = (0.5, 0.3, 0.5)
    clean = multipath.two_path_dump(None, 0.02, 0.0, offsets, peak, reflection=reflection, integer=False)
    expected = (1 << 20) * multipath.tap_values(peak, offsets + [0.0], 0.02, reflection)
    assert np.allclose(clean[:6], expected, rtol=0, atol=1e-6)
    assert clean[5] == clean[6]

    rng = np.random.default_rng(2)
    draws = np.array([multipath.two_path_dump(rng, 0.02, 0.0, offsets, peak, reflection=reflection, cn0=45.0,
                                              integer=False) for _ in range(4000)])
    noise = draws - np.array(clean)[None, :]
    sigma = (1 << 20) / math.sqrt(2 * 10 ** 4.5 * 1e-3)
    rail = np.concatenate([noise.real, noise.imag])
    measured = np.cov(rail[:, :6].T) / sigma ** 2
    points = np.array(offsets + [0.0])
    wanted = multipath.noise_correlation(points[:, None] - points[None, :], taps)
    assert np.abs(measured - wanted).max() < 0.06
