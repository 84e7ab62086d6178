"""A 1,023-chip code with one reflection at half amplitude through the testbench filter, tracked on early-minus-late and on double-delta."""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import (E5B_CHIP_RATE, E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B, SAMPLE_RATE, carrier_rate_word,  # noqa: E402
                    code_rate_word, double_delta_profile, plain_secondary, tracking_profile, warm_word)
from jndmodel import multipath, siggen  # noqa: E402
from jndmodel.codes import CodeDef  # noqa: E402

SAMPLES = 180000
CODE_LEN = 1023
UPDATE_SECONDS = CODE_LEN / 10.23e6
UPDATE_SAMPLES = CODE_LEN / E5B_CHIP_RATE
RING_BASE = 0x0002_0000
RING_SIZE = 0x0008_0000
EPOCH_PERIOD = 4096

# The smallest usable double-delta spacing with the testbench filter, taps 0 to 4 in 1/64 chip
TAPS = multipath.TAP_OFFSETS
INNER = TAPS[3] / 64
OUTER = TAPS[4] / 64
CN0 = 65.0

# input: (pilot inits, data inits, epoch sample, Doppler, reflection delay in chips, reflection phase in cycles)
INPUTS = {
    0: ((0x0123, 0x3ABC), (0x02F0, 0x1111), 600, 1500.0, 0.875, 0.0),
    1: ((0x1F00, 0x00F1), (0x3003, 0x0ACE), 377, -2200.0, 0.5, 0.5),
}
# channel: (input, mode); mode "eml" on profile 0, "dd" on profile 1
CHANNELS = {0: (0, "eml"), 1: (0, "dd"), 2: (1, "eml"), 3: (1, "dd")}
REFLECTION = 0.5

# Per-update loop gains of about 0.25 on each discriminator's slope at this spacing
EML_GAIN = (6750, 4)
DD_GAIN = (5430, 7)
DD_COUNT = 4
CL_THR = 128
PLL_BANDWIDTH = 100.0

# The channels start on the direct path and move to their tracking points. From SETTLED on, each
# record's code phase must lie within RECORD_TOLERANCE of the model's envelope and the mean within
# MEAN_TOLERANCE, a few times the loop's noise at this C/N0.
SETTLED = 120000
RECORD_TOLERANCE = 0.06
MEAN_TOLERANCE = 0.025


def gain_word(value):
    """K and S of g(e, K, S) for a per-update gain in Hz per cycle."""
    units = value * (1 << 48) / SAMPLE_RATE
    shift = 0
    while units / (1 << shift) >= 32767.5:
        shift += 1
    return int(round(units / (1 << shift))) | (shift << 16)


def profiles():
    words = tracking_profile(UPDATE_SECONDS)
    w0 = PLL_BANDWIDTH / 0.7845
    words[0] = gain_word(2.4 * w0)
    words[1] = gain_word(1.1 * w0 ** 2 * UPDATE_SECONDS)
    words[2] = gain_word(w0 ** 3 * UPDATE_SECONDS ** 2)
    words[5] = EML_GAIN[0] | (EML_GAIN[1] << 16)
    words[9] = 32768 | (3 << 16)
    eml = double_delta_profile(words, dd_count=DD_COUNT, cl_thr=CL_THR, dll_k1=DD_GAIN, enable=False)
    dd = double_delta_profile(words, dd_count=DD_COUNT, cl_thr=CL_THR, dll_k1=DD_GAIN)
    return eml, dd


def code_def(inits):
    return CodeDef(CODE_LEN, a_taps=E5B_TAPS_A, b_taps=E5B_TAPS_B, a_init=inits[0], b_init=inits[1],
                   a_stages=E5B_STAGES, b_stages=E5B_STAGES)


def direct(fe_input, fe_delay):
    pilot, data, epoch_sample, doppler, _, _ = INPUTS[fe_input]
    components = [siggen.Component(code_def(data)), siggen.Component(code_def(pilot), quadrature=True)]
    return siggen.Signal(components, chip_rate=E5B_CHIP_RATE, chip0=(fe_delay - epoch_sample) * E5B_CHIP_RATE,
                         doppler=doppler, cn0=CN0)


def aligned_start(fe_input, earliest):
    """First sample from `earliest` within a chip after a code epoch, its code fraction and carrier phase word."""
    _, _, epoch_sample, doppler, _, _ = INPUTS[fe_input]
    for start in range(earliest, earliest + 8000):
        within = ((start - epoch_sample) * E5B_CHIP_RATE) % CODE_LEN
        if within < 1.0:
            cycles = doppler * start / SAMPLE_RATE + 0.25
            return start, int(within * (1 << 32)) & 0xFFFFFFFF, int((cycles % 1.0) * (1 << 32)) & 0xFFFFFFFF
    raise ValueError("no aligned start")


# The first record follows every channel's first update
EPOCH_START = max(aligned_start(fe_input, 400)[0] for fe_input in INPUTS) + int(UPDATE_SAMPLES) + 200
EPOCH_COUNT = (SAMPLES - 600 - EPOCH_START) // EPOCH_PERIOD


def build(case):
    reg = case.reg
    case.build(engines=1)
    case.noise(SAMPLES + 64)
    front_end = siggen.FrontEnd()
    for fe_input, (_, _, _, _, delay, phase) in INPUTS.items():
        signal = direct(fe_input, case.defs.FE_DELAY)
        case.add_generated(fe_input, [signal, siggen.echo(signal, REFLECTION, delay, phase)], front_end=front_end)
    sec = plain_secondary(case)
    eml, dd = profiles()
    case.profile(0, eml)
    case.profile(1, dd)
    case.queue(0, RING_BASE, RING_SIZE)
    for channel, (fe_input, mode) in CHANNELS.items():
        pilot, data, _, doppler, _, _ = INPUTS[fe_input]
        start, frac, phase_word = aligned_start(fe_input, 400)
        words = case.channel_words(CODE_LEN, (E5B_TAPS_A, pilot[0], E5B_TAPS_B, pilot[1], E5B_STAGES, E5B_STAGES),
                                   (E5B_TAPS_A, data[0], E5B_TAPS_B, data[1], E5B_STAGES, E5B_STAGES),
                                   fe_input=fe_input, profile=int(mode == "dd"), data_en=True, sec=sec, taps=TAPS,
                                   carr_rate=carrier_rate_word(doppler), code_rate=code_rate_word(E5B_CHIP_RATE),
                                   start_frac=frac, start_phase=phase_word, start_sample=start, warm=warm_word(case))
        case.start_channel(channel, words)
    case.epochs(EPOCH_START, EPOCH_PERIOD)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)

    idle = [ch for ch in range(64) if ch not in CHANNELS]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=EPOCH_COUNT, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=list(CHANNELS))])
    case.check("case", module="top_dd_multipath", function="check_envelope")
    case.check("dumps", min_dumps=100)
    case.check("model")


def envelope_point(fe_input, mode):
    """The model's steady-state code error at this input's reflection (chips, positive when the replica lags)."""
    peak = multipath.Peak(multipath.filter_taps())
    _, _, _, _, delay, phase = INPUTS[fe_input]
    return multipath.tracking_point(mode, peak, INNER, OUTER, (REFLECTION, delay, phase))


def check_envelope(directory, check, lib):
    """Every record is locked, on double-delta exactly for the double-delta channels after DD_COUNT
    updates, and from SETTLED on each channel's code phase sits at the model's envelope point."""
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    errors = {channel: [] for channel in CHANNELS}
    for index in range(EPOCH_COUNT):
        words = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
        sample = words[1]
        for channel, (fe_input, mode) in CHANNELS.items():
            record = words[4 + 4 * channel: 8 + 4 * channel]
            status = lib.field(record[3], 48, 16)
            on_dd = lib.field(status, 0, 2) == 3 and not lib.field(status, 7, 1)
            if lib.field(status, 0, 2) != 3:
                raise lib.Failure(f"channel {channel} at epoch {sample}: status {status:#06x}, not locked")
            late = sample > EPOCH_START + (DD_COUNT + 2) * UPDATE_SAMPLES
            if on_dd != (mode == "dd") and (late or on_dd):
                raise lib.Failure(f"channel {channel} ({mode}) at epoch {sample}: status {status:#06x}")
            if sample >= SETTLED:
                _, _, epoch_sample, _, _, _ = INPUTS[fe_input]
                chip = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
                truth = ((sample - epoch_sample) * E5B_CHIP_RATE) % CODE_LEN
                errors[channel].append((chip - truth + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2)
    lines = []
    for channel, (fe_input, mode) in CHANNELS.items():
        # a lagging replica has the smaller code phase
        point = -envelope_point(fe_input, mode)
        values = errors[channel]
        if len(values) < 8:
            raise lib.Failure(f"channel {channel}: only {len(values)} records judged")
        worst = max(values, key=lambda value: abs(value - point))
        if abs(worst - point) > RECORD_TOLERANCE:
            raise lib.Failure(f"channel {channel} ({mode}): code error {worst:+.4f} chip, envelope {point:+.4f}")
        mean = sum(values) / len(values)
        if abs(mean - point) > MEAN_TOLERANCE or math.isnan(point):
            raise lib.Failure(f"channel {channel} ({mode}): mean code error {mean:+.4f} chip over {len(values)} "
                              f"records, envelope {point:+.4f} within {MEAN_TOLERANCE}")
        lines.append(f"ch {channel} {mode} {mean:+.4f} (envelope {point:+.4f})")
    return "; ".join(lines)
