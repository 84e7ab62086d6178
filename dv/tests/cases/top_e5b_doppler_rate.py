"""Two E5b-like satellites from the model's generator with a Doppler ramp and a C/N0, tracked from a programmed start."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import (E5B_CHIP_RATE, E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B, SAMPLE_RATE, carrier_rate_word,  # noqa: E402
                    code_rate_word, first_dump_sample, plain_secondary, tracking_profile)
from jndmodel import siggen  # noqa: E402
from jndmodel.codes import CodeDef  # noqa: E402

SAMPLES = 140000
CODE_LEN = 255
UPDATE_SECONDS = CODE_LEN / 10.23e6
RING_BASE = 0x0002_0000
RING_SIZE = 0x0002_0000
SYMBOL_BASE = 0x0005_0000
SYMBOL_SIZE = 0x0000_1000
EPOCH_START = 2500
EPOCH_PERIOD = 4096
EPOCH_COUNT = (SAMPLES - 2000 - EPOCH_START) // EPOCH_PERIOD

# Noise bandwidth of the carrier loop. At one update per 24.9 us epoch Bn*T is 0.05. The loop
# starts without the ramp in its rate integrator, and 2 kHz keeps the phase error this leaves
# (0.044 cycles at 600 kHz/s) well inside the lock detector's 30 degrees.
LOOP_BANDWIDTH = 2000.0

# Records are judged once the loop has had this many updates to learn the ramp
SETTLE_UPDATES = 20

# Allowance for the 4-bit front end and the loop's fixed point in the prompt's SNR
IMPLEMENTATION_LOSS_DB = 1.0

# Bounds are this many standard deviations of the loop's noise response
SIGMAS = 5.0

START_FROM = 400
UPDATE_SAMPLES = CODE_LEN / E5B_CHIP_RATE
UPDATE_LATENCY_SAMPLES = 700 // 8 + 1

# channel: (input, pilot inits, data inits, code epoch sample, Doppler at sample 0 in Hz, Hz/s, dB-Hz, phase)
CHANNELS = {
    0: (0, (0x0123, 0x3ABC), (0x02F0, 0x1111), 600, 1500.0, 6.0e5, 62.0, 0.3),
    5: (1, (0x1F00, 0x00F1), (0x3003, 0x0ACE), 377, -2200.0, -6.0e5, 58.0, 1.0),
}


def gain_word(value):
    """K and S of g(e, K, S) for a per-update gain in Hz per cycle, with K as large as 16 bits allow."""
    units = value * (1 << 48) / SAMPLE_RATE
    shift = 0
    while units / (1 << shift) >= 32767.5:
        shift += 1
    return int(round(units / (1 << shift))), shift


def loop_gains():
    """Third-order PLL gains b3*w0, a3*w0^2*T and w0^3*T^2 (Hz per cycle), as programmed after rounding."""
    w0 = LOOP_BANDWIDTH / 0.7845
    wanted = (2.4 * w0, 1.1 * w0 ** 2 * UPDATE_SECONDS, w0 ** 3 * UPDATE_SECONDS ** 2)
    words = [gain_word(value) for value in wanted]
    gains = [k * (1 << s) * SAMPLE_RATE / (1 << 48) for k, s in words]
    return words, gains


def profile():
    words = tracking_profile(UPDATE_SECONDS)
    (k1, s1), (k2, s2), (k3, s3) = loop_gains()[0]
    words[0] = k1 | (s1 << 16)
    words[1] = k2 | (s2 << 16)
    words[2] = k3 | (s3 << 16)
    words[9] = 32768 | (3 << 16)   # PLL_LOCK: cos 2phi over 0.5
    words[11] = 2 | (20 << 8)      # LADDER: phase lock after two updates
    return words


def code_def(inits):
    return CodeDef(CODE_LEN, a_taps=E5B_TAPS_A, b_taps=E5B_TAPS_B, a_init=inits[0], b_init=inits[1],
                   a_stages=E5B_STAGES, b_stages=E5B_STAGES)


def signal_of(channel, fe_delay):
    fe_input, pilot, data, epoch_sample, doppler, rate, cn0, phase = CHANNELS[channel]
    components = [siggen.Component(code_def(data)), siggen.Component(code_def(pilot), quadrature=True)]
    return siggen.Signal(components, chip_rate=E5B_CHIP_RATE, chip0=(fe_delay - epoch_sample) * E5B_CHIP_RATE,
                         doppler=doppler, doppler_rate=rate, phase0=phase, cn0=cn0)


def carrier_cycles(channel, sample):
    """Signal carrier phase in cycles on a processed sample."""
    _, _, _, _, doppler, rate, _, phase = CHANNELS[channel]
    seconds = sample / SAMPLE_RATE
    return doppler * seconds + 0.5 * rate * seconds ** 2 + phase / (2 * np.pi)


def doppler_at(channel, sample):
    _, _, _, _, doppler, rate, _, _ = CHANNELS[channel]
    return doppler + rate * sample / SAMPLE_RATE


def aligned_start(channel, earliest):
    """First sample from `earliest` within a chip after a code epoch, its code fraction and carrier phase word.

    The phase word turns the pilot prompt (on Q) onto I.
    """
    epoch_sample = CHANNELS[channel][3]
    for start in range(earliest, earliest + 4000):
        within = ((start - epoch_sample) * E5B_CHIP_RATE) % CODE_LEN
        if within < 1.0:
            cycles = carrier_cycles(channel, start) + 0.25
            return start, int(within * (1 << 32)) & 0xFFFFFFFF, int((cycles % 1.0) * (1 << 32)) & 0xFFFFFFFF
    raise ValueError("no aligned start")


def linear_loop(channel, updates):
    """The carrier filter of the loop specification in floating point, on the ramp and on unit noise.

    Returns, per update, the phase and rate errors (cycles, Hz) that the ramp leaves, and the standard
    deviations of both for discriminator noise of one cycle rms per update.
    """
    k1, k2, k3 = loop_gains()[1]
    rate = CHANNELS[channel][5]
    period = UPDATE_SECONDS

    def run(inputs, ramp):
        f1 = f2 = out = nco = 0.0
        phase_errors, rate_errors = [], []
        for k in range(updates):
            middle = (k + 0.5) * period
            error = (0.5 * rate * middle ** 2 if ramp else 0.0) - (nco + out * period / 2) + inputs[k]
            nco += out * period
            f1 += k3 * error
            f2 += f1 + k2 * error
            out = f2 + k1 * error
            end = (k + 1) * period
            phase_errors.append((0.5 * rate * end ** 2 if ramp else 0.0) - nco)
            rate_errors.append(out - (rate * end if ramp else 0.0))
        return np.array(phase_errors), np.array(rate_errors)

    phase_dynamic, rate_dynamic = run(np.zeros(updates), True)
    phase_response = np.zeros((updates, updates))
    rate_response = np.zeros((updates, updates))
    for j in range(updates):
        impulse = np.zeros(updates)
        impulse[j] = 1.0
        phase_response[:, j], rate_response[:, j] = run(impulse, False)
    return phase_dynamic, rate_dynamic, phase_response, rate_response


def discriminator_sigma(channel):
    """Prompt phase noise per update in cycles, 1 / (2 pi sqrt(2 C/N0 T)) with the loss allowance."""
    cn0 = 10 ** ((CHANNELS[channel][6] - IMPLEMENTATION_LOSS_DB) / 10)
    return 1.0 / (2 * np.pi * np.sqrt(2 * cn0 * UPDATE_SECONDS))


def update_count():
    return int(SAMPLES / SAMPLE_RATE / UPDATE_SECONDS) + 2


def dump_samples(channel):
    """Dump sample of every update, from the programmed start at the nominal code rate."""
    start, frac, _ = aligned_start(channel, START_FROM)
    first = first_dump_sample(start, CODE_LEN, code_rate_word(E5B_CHIP_RATE), frac)
    return first + UPDATE_SAMPLES * np.arange(update_count())


def in_force(channel, sample):
    """Updates whose rate can be in force on a sample: the last one, and the one before while its
    successor's update may still be on its way (at most 700 cycles)."""
    dumps = dump_samples(channel)
    last = int(np.searchsorted(dumps, sample - 2, side="right")) - 1
    candidates = [last]
    if sample - dumps[last] <= UPDATE_LATENCY_SAMPLES + 2:
        candidates.append(last - 1)
    return [k for k in candidates if k >= 0]


def predicted(channel):
    """For a record on a sample, the rate error that the ramp leaves, and its noise standard deviation.

    The rate of update k stands from its dump on, while the ramp moves on, so the ramp's move since
    the dump is part of the error."""
    phase_dynamic, rate_dynamic, phase_response, rate_response = linear_loop(channel, update_count())
    sigma = discriminator_sigma(channel)
    dumps = dump_samples(channel)
    rate = CHANNELS[channel][5]

    def rate_error(k, sample):
        return rate_dynamic[k] - rate * (sample - dumps[k]) / SAMPLE_RATE

    return rate_error, rate_response * sigma, phase_dynamic, phase_response * sigma


def build(case):
    reg = case.reg
    case.build(engines=1)
    case.params.update(axi_latency=60, axi_aw_stall=10, axi_w_stall=10, axi_b_stall=10)
    case.noise(SAMPLES + 64)
    for channel in CHANNELS:
        case.add_generated(CHANNELS[channel][0], [signal_of(channel, case.defs.FE_DELAY)])
    sec = plain_secondary(case)
    case.profile(0, profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)

    for channel, (fe_input, pilot, data, _, _, _, _, _) in CHANNELS.items():
        start, frac, phase_word = aligned_start(channel, START_FROM)
        pilot_code = (E5B_TAPS_A, pilot[0], E5B_TAPS_B, pilot[1], E5B_STAGES, E5B_STAGES)
        data_code = (E5B_TAPS_A, data[0], E5B_TAPS_B, data[1], E5B_STAGES, E5B_STAGES)
        words = case.channel_words(CODE_LEN, pilot_code, data_code, fe_input=fe_input, data_en=True, sec=sec,
                                   carr_rate=carrier_rate_word(doppler_at(channel, start)),
                                   code_rate=code_rate_word(E5B_CHIP_RATE), start_frac=frac,
                                   start_phase=phase_word, start_sample=start)
        case.start_channel(channel, words)
    case.epochs(EPOCH_START, EPOCH_PERIOD)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)

    # Each rate is too noisy to show the ramp alone, so the slope of the judged rates must be
    # resolved well enough that a loop holding one frequency fails.
    for channel in CHANNELS:
        bound = slope_bound(channel, judged_samples())
        if bound > 0.75 * abs(CHANNELS[channel][5]):
            raise ValueError(f"channel {channel}: slope bound {bound:.0f} Hz/s is over three quarters of the ramp")

    idle = [channel for channel in range(64) if channel not in CHANNELS]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=EPOCH_COUNT, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=list(CHANNELS))])
    case.check("model")
    case.check("case", module="top_e5b_doppler_rate", function="check_ramp")


def judged_samples():
    return EPOCH_START + EPOCH_PERIOD * np.arange(judged_from(), EPOCH_COUNT)


def slope_weights(samples):
    centred = samples / SAMPLE_RATE - (samples / SAMPLE_RATE).mean()
    return centred / (centred ** 2).sum()


def slope_bound(channel, samples):
    """Bound on the rates' least-squares slope error, from the loop's noise response at each record."""
    rate_noise = predicted(channel)[1]
    updates = [in_force(channel, sample)[0] for sample in samples]
    return SIGMAS * np.sqrt(((slope_weights(samples) @ rate_noise[updates]) ** 2).sum())


def judged_from():
    """Index of the first record set after the settling updates of every channel."""
    latest = max(dump_samples(channel)[SETTLE_UPDATES] for channel in CHANNELS)
    return int(-(-(latest - EPOCH_START) // EPOCH_PERIOD))


def signed(value, width):
    return value - ((value >> (width - 1)) << width)


def check_ramp(directory, check, lib):
    """Lock, carrier rate, the rates' slope and carrier phase of every judged record against the ramp."""
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    sets = [lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
            for index in range(EPOCH_COUNT)]
    lines = []
    for channel in CHANNELS:
        rate_error, rate_noise, phase_dynamic, phase_noise = predicted(channel)
        programmed = CHANNELS[channel][5]
        samples, phases, rates, lags, residuals, rows = [], [], [], [], [], []
        for words in sets[judged_from():]:
            sample = words[1]
            record = words[4 + 4 * channel: 8 + 4 * channel]
            status = lib.field(record[3], 48, 16)
            if lib.field(status, 0, 2) < 1 or not lib.field(status, 2, 1):
                raise lib.Failure(f"channel {channel} at epoch {sample}: status {status:#06x}, not in phase lock")
            rate = signed(lib.field(record[3], 0, 48), 48) * SAMPLE_RATE / 2.0 ** 48
            samples.append(sample)
            phases.append(signed(lib.field(record[2], 0, 32), 32) + lib.field(record[1], 0, 48) / 2.0 ** 48)
            rates.append(rate)

            # rate against the ramp, with the error the ramp leaves in the loop taken out
            best = None
            for k in in_force(channel, sample):
                residual = rate - doppler_at(channel, sample) - rate_error(k, sample)
                allowed = SIGMAS * np.sqrt((rate_noise[k] ** 2).sum())
                if best is None or abs(residual) / allowed < abs(best[0]) / best[1]:
                    best = (residual, allowed, k)
            residual, allowed, k = best
            if abs(residual) > allowed:
                raise lib.Failure(f"channel {channel}: carrier rate {rate:.1f} Hz at epoch {sample} is "
                                  f"{residual:.1f} Hz off the ramp and the loop's lag, bound {allowed:.1f} Hz")
            residuals.append(residual)
            lags.append(rate_error(k, sample))
            rows.append(rate_noise[k])
        samples = np.array(samples)

        # slope of the rates, its noise propagated through the loop's response
        slope = float(slope_weights(samples) @ (np.array(rates) - np.array(lags)))
        bound = SIGMAS * np.sqrt(((slope_weights(samples) @ np.array(rows)) ** 2).sum())
        if abs(slope - programmed) > bound:
            raise lib.Failure(f"channel {channel}: rates ramp at {slope:.0f} Hz/s, programmed {programmed:.0f} Hz/s, "
                              f"bound {bound:.0f} Hz/s")

        # Carrier phase against the signal, with the offset of the first judged record taken out.
        # Between updates the phase moves by the rate's distance from the ramp, for at most one update.
        settled = slice(SETTLE_UPDATES, len(phase_dynamic))
        expected_rates = np.array([doppler_at(channel, s) for s in samples])
        phase_bound = 2 * (np.abs(phase_dynamic[settled]).max()
                           + SIGMAS * np.sqrt((phase_noise[settled] ** 2).sum(axis=1)).max()
                           + np.abs(np.array(rates) - expected_rates).max() * UPDATE_SECONDS)
        signal = np.array([carrier_cycles(channel, s) for s in samples])
        drift = (np.array(phases) - phases[0]) - (signal - signal[0])
        worst = int(np.abs(drift).argmax())
        if abs(drift[worst]) > phase_bound:
            raise lib.Failure(f"channel {channel}: carrier phase off the signal by {drift[worst]:.4f} cycles at epoch "
                              f"{samples[worst]}, bound {phase_bound:.4f}")
        lines.append(f"channel {channel}: {len(samples)} records in lock, rate residual up to "
                     f"{np.abs(residuals).max():.0f} Hz, slope {slope:.0f} Hz/s of {programmed:.0f} within "
                     f"{bound:.0f}, phase within {np.abs(drift).max():.4f} of {phase_bound:.4f} cycles")
    return "; ".join(lines)
