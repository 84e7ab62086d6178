"""Blankers enabled after reset with no TRAIN and no floor write, under DME pulse pairs and tracking."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import SAMPLE_RATE, plain_secondary, tracking_profile  # noqa: E402
from top_sym_fifo_full import CODE_LEN, satellites  # noqa: E402
from jndmodel.blanker import DME_PAIR_SPACING, DME_PULSE_WIDTH  # noqa: E402

SAMPLES = 12000
NOISE_SIGMA = 1.0
PULSE_DB = 20.0
# threshold, pre, post, floor shift per input. The threshold of 14 keeps noise crossings
# below one in a million samples, so every blanked sample must belong to a pulse. The noise is
# low because the 4-bit inputs clip the pulses at 64 times its mean power.
# Input 0 has guards wide enough to blank a whole pulse, because with k = 9 the pulse edges
# that a narrow window lets through raise its estimate for longer than the pairs are apart.
SETTINGS = ((14.0, 110, 110, 9), (14.0, 40, 60, 6), (14.0, 20, 20, 7), (14.0, 10, 10, 8))
# Front-end periods of the first pulse of each pair. The first pair of input 0 falls inside its
# training period (2,048 periods), which lets it through. It raises the estimate for about
# 3,000 periods more, so the next pair comes later.
PAIRS = {0: (300, 4300, 6000, 7700, 9400), 1: (1500, 3600, 5900, 8200, 10300)}
TRACKED = {0: 0, 1: 1}
# A sample counts as part of a pulse where the pulse's amplitude is above this, in ADC steps
PULSE_EDGE = 1.0
EPOCH = SAMPLES - 1400
MEAS_BASE = 0x0003_0000
MEAS_SIZE = 0x0000_4000


def pulses(periods, first_pulses):
    """Pulse pairs as complex values on the front-end timeline, with each pair's own carrier phase."""
    sigma = DME_PULSE_WIDTH / (2 * math.sqrt(2 * math.log(2))) * SAMPLE_RATE
    amplitude = math.sqrt(10 ** (PULSE_DB / 10) * 2 * NOISE_SIGMA ** 2)
    n = np.arange(periods)
    values = np.zeros(periods, np.complex128)
    for index, first in enumerate(first_pulses):
        for centre in (first, first + DME_PAIR_SPACING * SAMPLE_RATE):
            envelope = amplitude * np.exp(-0.5 * ((n - centre) / sigma) ** 2)
            values += envelope * np.exp(1j * (2 * np.pi * 0.9e6 * n / SAMPLE_RATE + index))
    return values


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64, sigma=NOISE_SIGMA)
    sats = satellites(count=2)
    rng = np.random.default_rng(83)
    for channel, sat in sats.items():
        sat.render(case)
        entry = case.fe[sat.fe_input]
        entry["noise"] = NOISE_SIGMA * (rng.normal(0, 1, case.fe_periods) + 1j * rng.normal(0, 1, case.fe_periods))
    for fe_input, first_pulses in PAIRS.items():
        case.add_interference(fe_input, pulses(case.fe_periods, first_pulses))

    # Enables first, before anything else, and never a TRAIN bit or a floor write
    for fe_input, (threshold, pre, post, shift) in enumerate(SETTINGS):
        case.blanker(fe_input, threshold, pre, post, shift, window=10, train=False)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)
    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(600 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))
    case.queue(defs.Q_MEAS, MEAS_BASE, MEAS_SIZE)
    case.epochs(EPOCH, 4096)

    # Training flag while it runs, then the counts
    case.wait(200)
    for fe_input in range(4):
        case.rv(case.blanker_reg(fe_input, reg.BLANK_STATUS))
    case.wait(SAMPLES - 200)
    for fe_input in range(4):
        for read in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_STATUS):
            case.rv(case.blanker_reg(fe_input, read))
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("dumps", min_dumps=20, min_blanked=500)
    case.check("meas_sets", ring_base=MEAS_BASE, ring_size=MEAS_SIZE,
               groups=[dict(count=1, start=EPOCH, period=4096, active_channels=list(TRACKED.values()))])
    case.check("case", module="top_blanker_enable_untrained", function="check_windows")
    case.check("model")


def windows(fe_input, periods):
    """Processed samples that a crossing inside a pulse of this input may blank, and each pulse's own span."""
    _, pre, post, _ = SETTINGS[fe_input]
    allowed = np.zeros(periods, bool)
    spans = []
    if fe_input in PAIRS:
        inside = np.abs(pulses(periods, PAIRS[fe_input])) > PULSE_EDGE
        edges = np.flatnonzero(np.diff(inside.astype(np.int8)))
        for start, stop in zip(edges[::2] + 1, edges[1::2] + 1):
            spans.append((start, stop))
            allowed[max(start - pre, 0):stop + post] = True
    return allowed, spans


def check_windows(directory, check, lib):
    """No blanked sample outside a pulse's guard window, in the model's flags and in the design's
    dumps, pulses after the training period blanked, and the one inside it let through."""
    import check_dumps
    from jndmodel import defs, regs, top

    delay = defs.FE_DELAY
    expected = check_dumps.replay_of(directory)
    segment = expected.segments[0]
    accesses = top.read_host_log(str(Path(directory) / "host_log.txt"))[0].accesses
    notes = []
    for fe_input, (_, pre, post, shift) in enumerate(SETTINGS):
        enable = [a for a in accesses if a.cmd == "W" and a.addr == regs.BLANKER_WINDOW + regs.BLANK_STRIDE * fe_input
                  + regs.BLANK_CTRL][0]
        # crossings are blocked for input periods m to m + 4 * 2^k - 1
        training_end = enable.sample + (4 << shift)
        flags = segment.samples.blank[fe_input][delay:]
        periods = len(flags)
        allowed, spans = windows(fe_input, periods)
        stray = np.flatnonzero(flags & ~allowed)
        if len(stray):
            raise lib.Failure(f"input {fe_input}: the model blanks {len(stray)} samples outside every guard window, "
                              f"the first at front-end period {stray[0]} (training ends at {training_end})")
        caught = after = 0
        for start, stop in spans:
            hit = int(flags[start:stop].sum())
            if stop + post < training_end and hit:
                raise lib.Failure(f"input {fe_input}: pulse at periods {start} to {stop} inside the training "
                                  f"period is blanked ({hit} samples)")
            if start - pre > training_end:
                after += 1
                caught += hit >= (stop - start) // 2
        if after and caught < after - 2:
            raise lib.Failure(f"input {fe_input}: {caught} of the {after} pulses after the training period are "
                              "blanked for half their length")
        notes.append(f"input {fe_input}: {int(flags.sum())} blanked, {caught} pulses caught after period "
                     f"{training_end}")

    # The design's own counts: no dump carries more blanked samples than its integration has
    # inside guard windows, so one that lies clear of them carries none
    checked = clear = 0
    length = int(round(CODE_LEN / (10.23e6 / SAMPLE_RATE)))
    for cycle, channel, record in check_dumps.read_dumps(directory):
        fe_input = [k for k, ch in TRACKED.items() if ch == channel]
        if not fe_input:
            continue
        allowed, _ = windows(fe_input[0], SAMPLES + 64)
        first = record.sample - length - 2 - delay
        last = record.sample + 2 - delay
        if first < 0 or last >= len(allowed):
            continue
        inside = int(allowed[first:last + 1].sum())
        checked += 1
        clear += inside == 0
        if record.blank_count > inside:
            raise lib.Failure(f"channel {channel}: dump at sample {record.sample} carries {record.blank_count} "
                              f"blanked samples, and only {inside} of its samples lie in guard windows")
    if checked < 20 or clear < 3:
        raise lib.Failure(f"{checked} dumps judged, {clear} of them clear of the guard windows")
    return "; ".join(notes) + f"; {checked} dumps of the design within the windows, {clear} clear of them"
