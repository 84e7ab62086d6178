#!/usr/bin/env python3
"""Runs one blanker or notch case in the simulator and compares the log with front_ref."""

import argparse
import math
import os
import subprocess
import sys
from pathlib import Path

import numpy as np

BENCH = Path(__file__).resolve().parent
ROOT = BENCH.parents[2]
sys.path.insert(0, str(BENCH))
sys.path.insert(0, str(ROOT / "dv" / "model"))
from front_ref import Blanker, Notch, defs, regs  # noqa: E402
from jndmodel import blanker as dme  # noqa: E402
from jndmodel import notch as project_notch  # noqa: E402

OP_WRITE, OP_READ, OP_RESET, OP_END = 0, 1, 2, 3
PROBE = 1 << 31
SLICE_STRIDE = 0x20
CYCLES = 8


def quantize(values, rng=None):
    i = np.clip(np.round(values.real), -32, 31).astype(int)
    q = np.clip(np.round(values.imag), -32, 31).astype(int)
    return i, q


def noise(rng, count, sigma):
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


class Case:
    # The unit's input number, which picks its slice of the register window
    input_index = 1

    def __init__(self, unit, seed):
        self.unit = unit
        self.slice = SLICE_STRIDE * self.input_index
        self.rng = np.random.default_rng(seed)
        self.samples = None
        self.ops = []
        self.cycle = 40

    def at(self, cycle):
        self.cycle = max(self.cycle, cycle)

    def write(self, offset, value, gap=6):
        self.ops.append((self.cycle, OP_WRITE, self.slice + offset, value & 0xFFFFFFFF))
        self.cycle += gap

    def read(self, offset, gap=6):
        self.ops.append((self.cycle, OP_READ, self.slice + offset, 0))
        self.cycle += gap

    def probe(self, address, write):
        self.ops.append((self.cycle, OP_WRITE if write else OP_READ, address, 0x1234))
        self.cycle += 10

    def reset(self, length):
        self.ops.append((self.cycle, OP_RESET, 0, length))
        self.cycle += length

    def set_samples(self, i, q, flag):
        flag = np.asarray(flag, bool)
        i = np.where(flag, 0, i)
        q = np.where(flag, 0, q)
        self.samples = list(zip(flag.astype(int), i, q))

    def files(self, work):
        work.mkdir(parents=True, exist_ok=True)
        with open(work / "samples.hex", "w") as handle:
            for flag, i, q in self.samples:
                handle.write(f"{(flag << 12) | ((i & 63) << 6) | (q & 63):04x}\n")
        end = max(self.cycle, (len(self.samples) - 300) * CYCLES)
        with open(work / "ops.hex", "w") as handle:
            for cycle, kind, address, data in sorted(self.ops, key=lambda op: op[0]) + [(end, OP_END, 0, 0)]:
                handle.write(f"{cycle:08x}\n{kind:08x}\n{address:08x}\n{data:08x}\n")
        return end


# Blanker cases

def blanker_signal(case, count, sigma, duty, peak_db, miss=0.0, seed=1):
    rng = case.rng
    values = noise(rng, count, sigma)
    pulses = dme.dme_pairs(count, peak_power=2 * sigma * sigma * 10 ** (peak_db / 10), duty=duty, seed=seed,
                           offset_hz=1.1e6)
    i, q = quantize(values + pulses)
    flag = rng.random(count) < miss
    case.set_samples(i, q, flag)
    return np.abs(pulses) > 2 * sigma


def read_all_blanker(case):
    for offset in range(0, 0x20, 4):
        case.read(offset)


def case_blanker_pulses(seed):
    case = Case(0, seed)
    blanker_signal(case, 40000, 3.0, 0.1, 20.0, miss=0.02, seed=seed)
    case.write(regs.BLANK_GUARD, 40 | (60 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, 1 | 2 | (6 << 4) | (9 << 8))
    read_all_blanker(case)
    for period in range(1500, 20000, 1100):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        read_all_blanker(case)
    case.at(21000 * CYCLES)
    case.write(regs.BLANK_COUNT, 0xFFFF_FFF0)
    case.write(regs.BLANK_DUTY, 5)
    case.probe(0x80 + 4 * int(case.rng.integers(32)), True)
    case.probe(case.slice + PROBE, False)
    case.at(30000 * CYCLES)
    case.write(regs.BLANK_FLOOR, 18 << 6)
    for period in range(31000, 39000, 1100):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        read_all_blanker(case)
    return case


def case_blanker_mid_pulse(seed):
    case = Case(0, seed)
    hits = blanker_signal(case, 60000, 2.5, 0.15, 22.0, seed=seed + 7)
    case.write(regs.BLANK_FLOOR, 13 << 5)
    case.write(regs.BLANK_GUARD, 30 | (50 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x060)
    case.write(regs.BLANK_CTRL, 1 | (5 << 4) | (8 << 8))
    starts = [p for p in range(1, len(hits)) if hits[p] and not hits[p - 1] and p > 600]
    settings = [
        (regs.BLANK_GUARD, 5 | (10 << 16)),
        (regs.BLANK_GUARD, 127 | (255 << 16)),
        (regs.BLANK_THRESHOLD, 0x3FF),
        (regs.BLANK_THRESHOLD, 0x020),
        (regs.BLANK_CTRL, 0 | (5 << 4) | (8 << 8)),
        (regs.BLANK_CTRL, 1 | (7 << 4) | (8 << 8)),
        (regs.BLANK_FLOOR, 0),
        (regs.BLANK_COUNT, 3),
    ]
    for index, start in enumerate(starts[:48]):
        # while the pulse is detected, or while its samples leave the line blanked
        case.at((start + int(case.rng.integers(-40, 260))) * CYCLES + int(case.rng.integers(8)))
        offset, value = settings[index % len(settings)]
        case.write(offset, value)
        case.read(regs.BLANK_COUNT)
        case.read(regs.BLANK_STATUS)
    return case


def case_blanker_reset(seed):
    case = Case(0, seed)
    hits = blanker_signal(case, 30000, 3.0, 0.1, 20.0, seed=seed + 3)
    program = [(regs.BLANK_GUARD, 20 | (40 << 16)), (regs.BLANK_THRESHOLD, 0x080),
               (regs.BLANK_FLOOR, 18 << 4), (regs.BLANK_CTRL, 1 | (4 << 4) | (8 << 8))]
    for offset, value in program:
        case.write(offset, value)
    starts = [p for p in range(1, len(hits)) if hits[p] and not hits[p - 1] and p > 2000]
    for start in starts[:6]:
        case.at((start + 10) * CYCLES + int(case.rng.integers(8)))
        case.reset(5 + int(case.rng.integers(12)))
        # first access in the first cycle out of reset
        case.read(regs.BLANK_CTRL, gap=4)
        read_all_blanker(case)
        for offset, value in program:
            case.write(offset, value)
    return case


def case_blanker_random(seed):
    case = Case(0, seed)
    count = 40000
    rng = case.rng
    values = noise(rng, count, rng.uniform(1, 6))
    pulses = dme.dme_pairs(count, peak_power=300.0, duty=0.15, seed=seed)
    values = values + pulses
    values[rng.random(count) < 0.01] = -32 - 32j
    i, q = quantize(values)
    case.set_samples(i, q, rng.random(count) < 0.05)
    case.write(regs.BLANK_CTRL, 1 | 2 | (3 << 4) | (8 << 8))
    while case.cycle < (count - 400) * CYCLES:
        choice = int(rng.integers(8))
        if choice == 0:
            case.write(regs.BLANK_CTRL, int(rng.integers(1 << 16)))
        elif choice == 1:
            case.write(regs.BLANK_THRESHOLD, int(rng.integers(1 << 12)))
        elif choice == 2:
            case.write(regs.BLANK_GUARD, int(rng.integers(1 << 32)))
        elif choice == 3:
            case.write(regs.BLANK_FLOOR, int(rng.integers(1 << 32)))
        elif choice == 4:
            case.write(regs.BLANK_COUNT, int(rng.choice([0, 0xFFFFFFFE, int(rng.integers(1 << 32))])))
        elif choice == 5:
            case.write(4 * int(rng.integers(5, 8)), int(rng.integers(1 << 32)))
        else:
            case.read(4 * int(rng.integers(8)))
        case.cycle += int(rng.integers(20, 900))
    return case


def probe_neighbours(case):
    """Reads and writes of the other seven slices and of this slice under another unit select."""
    for other in range(8):
        if other != case.input_index:
            for write in (False, True):
                case.probe(SLICE_STRIDE * other + 4 * int(case.rng.integers(8)), write)
    for write in (False, True):
        case.probe(case.slice + PROBE + 4 * int(case.rng.integers(8)), write)


def pulse_pairs(count, starts, peak_power, offset_hz, rng):
    """DME pulse pairs of the project model's shape, the first pulse of each pair centred on a given period."""
    t = np.arange(count)
    sigma = dme.DME_PULSE_WIDTH * dme.SAMPLE_RATE / (2 * math.sqrt(2 * math.log(2)))
    spacing = dme.DME_PAIR_SPACING * dme.SAMPLE_RATE
    envelope = np.zeros(count)
    for start in starts:
        for centre in (start, start + spacing):
            envelope += np.exp(-0.5 * ((t - centre) / sigma) ** 2)
    phase = 2 * math.pi * offset_hz / dme.SAMPLE_RATE * t + rng.uniform(0, 2 * math.pi)
    return math.sqrt(peak_power) * envelope * np.exp(1j * phase)


def case_blanker_window(seed):
    """Every register of the input's slice at its limits, in one run: recovery from a floor
    of 0 after a training on a silent input, a count written to its maximum and to just below it, training, the largest floor with the
    largest threshold and shift, duty windows in and out of range, the enable cleared and the
    guards cut while a pulse is blanked, and a reset in mid-pulse."""
    case = Case(0, seed)
    count = 40000
    values = noise(case.rng, count, 3.0)
    values[:1500] = 0
    # Pairs 20 dB above the noise from period 16500 on, three of them placed for the
    # steps below
    first, second, third = 21500, 26500, 31500
    starts = [16500, 18000, 19500, first, 23500, second, 29000, third, 33500, 35500, 37500]
    starts = [start + int(case.rng.integers(-100, 100)) for start in starts]
    first, second, third = starts[3], starts[5], starts[7]
    pulses = pulse_pairs(count, starts, 2 * 9.0 * 100.0, 0.9e6, case.rng)
    i, q = quantize(values + pulses)
    flag = np.zeros(count, bool)
    flag[20000:] = case.rng.random(count - 20000) < 0.02
    flag[24000:24300] = True
    case.set_samples(i, q, flag)

    # The enable trains the estimate on a silent input, which leaves it at 0, and
    # the recovery rule must act once the noise starts
    case.write(regs.BLANK_GUARD, 16)
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, 1 | (6 << 4) | (8 << 8))
    case.read(regs.BLANK_STATUS)
    for period in (2000, 9500, 12000):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        read_all_blanker(case)

    # Read-only offsets refuse writes, and a count written to its maximum stays there
    case.at(12500 * CYCLES)
    for offset in (regs.BLANK_DUTY, regs.BLANK_DUTY_SEQ, regs.BLANK_STATUS):
        case.write(offset, int(case.rng.integers(1 << 32)))
    case.at(13000 * CYCLES + 3)
    case.write(regs.BLANK_COUNT, 0xFFFF_FFFF)

    # Training with a smaller shift and a window size out of range, started at every
    # phase of a period
    for phase in range(8):
        case.at((13400 + 12 * phase) * CYCLES + phase)
        case.write(regs.BLANK_CTRL, 1 | 2 | (4 << 4) | (31 << 8))
        case.read(regs.BLANK_STATUS, gap=60)
    for _ in range(4):
        case.read(regs.BLANK_STATUS, gap=60)
    case.at(13700 * CYCLES)
    read_all_blanker(case)

    # The largest floor, threshold and shift: the widest compare, and nothing crosses
    case.at(14000 * CYCLES + 1)
    case.write(regs.BLANK_FLOOR, regs.BLANK_FLOOR_MASK)
    case.write(regs.BLANK_THRESHOLD, 0x3FF)
    case.write(regs.BLANK_CTRL, 1 | (15 << 4) | (9 << 8))
    for period in (14200, 14900):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        read_all_blanker(case)

    # Trained floor, the largest guards and the smallest duty window before the pulses
    case.at(15500 * CYCLES)
    case.write(regs.BLANK_FLOOR, 18 << 6)
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_GUARD, 127 | (255 << 16))
    case.write(regs.BLANK_CTRL, 1 | (6 << 4) | (8 << 8))

    # Count writes at every phase of a period, then a count just below its maximum:
    # the saturation event
    for phase in range(8):
        case.at((19000 + 10 * phase) * CYCLES + phase)
        case.write(regs.BLANK_COUNT, 1000 * phase)
        case.read(regs.BLANK_COUNT)
    case.at(20000 * CYCLES + 2)
    case.write(regs.BLANK_COUNT, 0xFFFF_FFF0)

    # The enable cleared while a pulse is blanked, and set again later
    case.at((first - 60) * CYCLES + int(case.rng.integers(8)))
    case.write(regs.BLANK_CTRL, 0 | (6 << 4) | (8 << 8))
    case.read(regs.BLANK_CTRL)
    case.at((first + 2500) * CYCLES + int(case.rng.integers(8)))
    case.write(regs.BLANK_CTRL, 1 | (6 << 4) | (10 << 8))

    # Both guards cut to 0 while a pulse is blanked
    case.at((second - 80) * CYCLES + int(case.rng.integers(8)))
    case.write(regs.BLANK_GUARD, 0)
    case.at((second + 3000) * CYCLES)
    case.write(regs.BLANK_GUARD, 64 | (128 << 16))

    # Other slices and the other unit selects do not answer
    case.at(29000 * CYCLES)
    probe_neighbours(case)

    # Reset in mid-pulse, an access in the first cycle after it, then the same program
    case.at((third - 60) * CYCLES + int(case.rng.integers(8)))
    case.reset(5 + int(case.rng.integers(12)))
    case.read(regs.BLANK_CTRL, gap=4)
    case.write(regs.BLANK_FLOOR, 18 << 6)
    case.write(regs.BLANK_GUARD, 20 | (40 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, 1 | (6 << 4) | (8 << 8))

    # All registers at random phases through the pulses, in between the steps above
    for period in range(16500, 39500, 1300):
        case.cycle = period * CYCLES + int(case.rng.integers(8))
        read_all_blanker(case)
    case.needs = ["events", "recovery segments", "writes refused", "writes while blanking", "resets while blanking"]
    return case


def case_blanker_enable_trains(seed):
    """Enabled after reset without TRAIN, with DME pairs in noise from the start, one of them
    inside the training period. Later a control write with the enable already set, then the
    enable cleared and set again, which trains once more."""
    case = Case(0, seed)
    count = 32000
    sigma = 3.0
    values = noise(case.rng, count, sigma)
    starts = [150] + [int(start) + int(case.rng.integers(-200, 200))
                      for start in (3000, 5500, 8000, 10500, 13000, 16000, 18500, 22500, 25000, 27500)]
    pulses = pulse_pairs(count, starts, 2 * sigma * sigma * 100.0, 1.3e6, case.rng)
    i, q = quantize(values + pulses)
    case.set_samples(i, q, np.zeros(count, bool))
    pre, post, shift = 20, 40, 8
    case.write(regs.BLANK_GUARD, pre | (post << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, 1 | (shift << 4) | (10 << 8))
    for period in (100, 900, 1100, 2000):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        case.read(regs.BLANK_STATUS)
        case.read(regs.BLANK_FLOOR)

    # The enable already set: no new training
    case.at(14500 * CYCLES + int(case.rng.integers(8)))
    case.write(regs.BLANK_CTRL, 1 | (shift << 4) | (9 << 8))
    case.read(regs.BLANK_STATUS, gap=40)
    case.read(regs.BLANK_STATUS)

    # Cleared and set again: a second training
    case.at(20000 * CYCLES + int(case.rng.integers(8)))
    case.write(regs.BLANK_CTRL, 0 | (shift << 4) | (10 << 8))
    case.at(20600 * CYCLES + int(case.rng.integers(8)))
    case.write(regs.BLANK_CTRL, 1 | (shift << 4) | (10 << 8))
    for period in (20700, 21500, 21800):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        case.read(regs.BLANK_STATUS)
    case.enable_trains = {"pre": pre, "post": post, "threshold": 8.0, "noise_power": 2 * sigma * sigma,
                          "pulse": np.abs(pulses) > 2 * sigma,
                          "centres": sorted(set(starts) | {start + round(dme.DME_PAIR_SPACING * dme.SAMPLE_RATE)
                                                           for start in starts})}
    return case


# Recovery from a low floor estimate. Each case plays steady noise into a
# blanker whose estimate ends up far below the floor, and checks that the
# output comes back after the excess count fills. The same stimulus through a
# reference without the recovery rule must stay blanked, which shows that the
# case needs the rule.
RECOVERY_CTRL = 1 | (8 << 8)


def noise_samples(case, sigmas):
    values = np.concatenate([noise(case.rng, count, sigma) for count, sigma in sigmas])
    i, q = quantize(values)
    case.set_samples(i, q, np.zeros(len(values), bool))


def case_blanker_recover_reset(seed):
    """Enabled after reset on a silent input, so the training leaves the estimate at 0 and the
    noise that follows crosses everywhere."""
    case = Case(0, seed)
    noise_samples(case, [(2000, 0.0), (30000, 3.0)])
    case.write(regs.BLANK_GUARD, 20 | (40 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, RECOVERY_CTRL | (6 << 4))
    for period in range(1000, 31000, 1500):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        case.read(regs.BLANK_FLOOR)
    case.recovery = {"after": 22000, "stuck_from": 6000}
    return case


def case_blanker_recover_step(seed):
    case = Case(0, seed)
    noise_samples(case, [(10000, 1.5), (30000, 6.0)])
    case.write(regs.BLANK_GUARD, 40 | (60 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, RECOVERY_CTRL | 2 | (6 << 4))
    for period in range(1000, 39000, 1500):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        case.read(regs.BLANK_FLOOR)
    case.recovery = {"after": 30000, "stuck_from": 14000, "quiet_before": (2000, 10000)}
    return case


def case_blanker_recover_shift(seed):
    case = Case(0, seed)
    noise_samples(case, [(50000, 3.0)])
    case.write(regs.BLANK_GUARD, 30 | (50 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, RECOVERY_CTRL | 2 | (5 << 4))
    # a larger shift without a new floor leaves S 2^6 times too small
    case.at(6000 * CYCLES)
    case.write(regs.BLANK_CTRL, RECOVERY_CTRL | (11 << 4))
    for period in range(1000, 49000, 1500):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        case.read(regs.BLANK_FLOOR)
    case.recovery = {"after": 40000, "stuck_from": 10000, "quiet_before": (1000, 6000)}
    return case


def case_blanker_dme_recovery(seed):
    """DME pulse pairs at 3 % duty, 20 dB above the noise, with both guards at their largest.
    Training is followed by 10 ms of pulses, and the recovery rule must never act."""
    case = Case(0, seed)
    count = 570000
    values = noise(case.rng, count, 3.0)
    values = values + dme.dme_pairs(count, peak_power=2 * 9.0 * 100.0, duty=0.03, seed=seed, offset_hz=0.7e6)
    i, q = quantize(values)
    case.set_samples(i, q, np.zeros(count, bool))
    case.write(regs.BLANK_GUARD, 127 | (255 << 16))
    case.write(regs.BLANK_THRESHOLD, 0x080)
    case.write(regs.BLANK_CTRL, 1 | 2 | (6 << 4) | (16 << 8))
    for period in range(5000, count - 1000, 25000):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        read_all_blanker(case)
    case.recovery = {"never": True}
    return case


# Notch cases

def tones(case, count, specs, sigma):
    t = np.arange(count)
    values = noise(case.rng, count, sigma)
    for freq, amplitude in specs:
        values = values + amplitude * np.exp(2j * math.pi * freq / 56.25e6 * t + 1j * case.rng.uniform(0, 6))
    return values


def freq_word(hz):
    return round(hz / 56.25e6 * 2 ** 32) & 0xFFFFFFFF


def case_notch_tones(seed):
    case = Case(1, seed)
    count = 20000
    values = tones(case, count, [(3.1e6, 21), (-5.3e6, 15)], 1.5)
    flag = np.zeros(count, bool)
    for start in case.rng.integers(1000, count - 500, 12):
        flag[start:start + int(case.rng.integers(50, 400))] = True
    i, q = quantize(values)
    case.set_samples(i, q, flag)
    case.write(regs.NOTCH0_FREQ, freq_word(2.9e6))
    case.write(regs.NOTCH1_FREQ, freq_word(-5.0e6))
    case.write(regs.NOTCH0_CTRL, 1 | (6 << 4) | (14 << 8))
    case.write(regs.NOTCH1_CTRL, 1 | (6 << 4) | (14 << 8))
    for period in range(500, count - 500, 700):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        for offset in (0, 4, 8, 12):
            case.read(offset)
    return case


def case_notch_settings(seed):
    case = Case(1, seed)
    count = 16000
    rng = case.rng
    values = tones(case, count, [(rng.uniform(-10e6, 10e6), 20), (rng.uniform(-10e6, 10e6), 8)], 2.0)
    i, q = quantize(values)
    case.set_samples(i, q, rng.random(count) < 0.03)
    while case.cycle < (count - 400) * CYCLES:
        choice = int(rng.integers(6))
        section = 8 * int(rng.integers(2))
        if choice == 0:
            case.write(section, int(rng.integers(1 << 16)) | 1)
        elif choice == 1:
            case.write(section, int(rng.integers(1 << 16)))
        elif choice == 2:
            case.write(section + 4, int(rng.integers(1 << 32)))
        elif choice == 3:
            case.write(0x10 + 4 * int(rng.integers(4)), 7)
        elif choice == 4:
            case.probe(0x80 + 4 * int(rng.integers(32)), bool(rng.integers(2)))
        else:
            case.read(4 * int(rng.integers(8)))
        case.cycle += int(rng.integers(5, 700))
    return case


def case_notch_reset(seed):
    case = Case(1, seed)
    count = 12000
    values = tones(case, count, [(4.4e6, 21)], 1.5)
    i, q = quantize(values)
    case.set_samples(i, q, np.zeros(count, bool))
    program = [(regs.NOTCH0_CTRL, 1 | (5 << 4) | (14 << 8)), (regs.NOTCH1_CTRL, 1 | (6 << 4) | (12 << 8)),
               (regs.NOTCH0_FREQ, freq_word(4.0e6))]
    for offset, value in program:
        case.write(offset, value)
    for period in (3000, 6500, 9000):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        case.reset(4 + int(case.rng.integers(10)))
        case.read(regs.NOTCH0_CTRL, gap=4)
        for offset, value in program:
            case.write(offset, value)
    return case


def case_notch_full_scale(seed):
    case = Case(1, seed)
    count = 12000
    t = np.arange(count)
    values = 45 * np.exp(2j * math.pi * 0.7e6 / 56.25e6 * t)
    values[4000:6000] = -32 - 32j
    i, q = quantize(values)
    case.set_samples(i, q, np.zeros(count, bool))
    case.write(regs.NOTCH0_CTRL, 1 | (8 << 4) | (10 << 8))
    case.write(regs.NOTCH1_CTRL, 1 | (15 << 4) | (20 << 8))
    case.write(regs.NOTCH1_FREQ, freq_word(0.7e6))
    return case


def read_all_notch(case):
    for offset in range(0, 0x20, 4):
        case.read(offset)


def case_notch_window(seed):
    """Every offset of the input's slice, radius and step at and beyond their limits, a section
    disabled and enabled again in mid-run, frequency writes in one period and at every phase,
    and a reset in mid-run."""
    case = Case(1, seed)
    count = 16000
    values = tones(case, count, [(2.2e6, 20), (-6.1e6, 12)], 1.5)
    flag = np.zeros(count, bool)
    for start in case.rng.integers(1000, count - 500, 6):
        flag[start:start + int(case.rng.integers(50, 300))] = True
    i, q = quantize(values)
    case.set_samples(i, q, flag)
    program = [(regs.NOTCH0_FREQ, freq_word(2.0e6)), (regs.NOTCH1_FREQ, freq_word(-6.0e6)),
               (regs.NOTCH0_CTRL, 1 | (6 << 4) | (14 << 8)), (regs.NOTCH1_CTRL, 1 | (6 << 4) | (14 << 8))]
    for offset, value in program:
        case.write(offset, value)
    read_all_notch(case)

    # Unmapped offsets refuse writes too
    case.at(1000 * CYCLES)
    for offset in range(0x10, 0x20, 4):
        case.write(offset, int(case.rng.integers(1 << 32)))

    # Radius below 2 and above 8, step 0 and 31, on both sections
    limits = [(regs.NOTCH0_CTRL, 1 | (0 << 4) | (31 << 8)), (regs.NOTCH0_CTRL, 1 | (15 << 4) | (0 << 8)),
              (regs.NOTCH1_CTRL, 1 | (1 << 4) | (31 << 8)), (regs.NOTCH1_CTRL, 1 | (9 << 4) | (14 << 8)),
              (regs.NOTCH0_CTRL, 1 | (8 << 4) | (14 << 8)), (regs.NOTCH1_CTRL, 1 | (2 << 4) | (12 << 8))]
    for index, (offset, value) in enumerate(limits):
        case.at((2000 + 300 * index) * CYCLES + int(case.rng.integers(8)))
        case.write(offset, value)
        read_all_notch(case)

    # Two frequency writes to one section in one period, then a control and a frequency
    # write to the other section in one period
    case.at(4200 * CYCLES + 1)
    case.write(regs.NOTCH0_FREQ, freq_word(1.0e6), gap=3)
    case.write(regs.NOTCH0_FREQ, freq_word(2.1e6), gap=3)
    case.at(4500 * CYCLES + 1)
    case.write(regs.NOTCH1_CTRL, 1 | (6 << 4) | (13 << 8), gap=3)
    case.write(regs.NOTCH1_FREQ, freq_word(-6.2e6), gap=3)
    read_all_notch(case)

    # Section 0 disabled in mid-run and enabled again with a new frequency
    case.at(5000 * CYCLES + int(case.rng.integers(8)))
    case.write(regs.NOTCH0_CTRL, 0 | (6 << 4) | (14 << 8))
    case.at(6000 * CYCLES + int(case.rng.integers(8)))
    read_all_notch(case)
    case.write(regs.NOTCH0_FREQ, freq_word(2.3e6))
    case.write(regs.NOTCH0_CTRL, 1 | (6 << 4) | (14 << 8))

    # Frequency writes answered at every phase of a period
    for phase in range(8):
        case.at((7000 + 100 * phase) * CYCLES + phase)
        case.write(regs.NOTCH1_FREQ, freq_word(-6.1e6 + 1e4 * phase), gap=3)
        case.read(regs.NOTCH1_FREQ, gap=3)

    # Other slices and the other unit selects do not answer
    case.at(9000 * CYCLES)
    probe_neighbours(case)

    # Reset in mid-run, an access in the first cycle after it, then the same program
    case.at(11000 * CYCLES + int(case.rng.integers(8)))
    case.reset(4 + int(case.rng.integers(10)))
    case.read(regs.NOTCH0_FREQ, gap=4)
    for offset, value in program:
        case.write(offset, value)
    for period in range(11500, count - 500, 700):
        case.at(period * CYCLES + int(case.rng.integers(8)))
        read_all_notch(case)
    case.needs = ["writes refused"]
    return case


CASES = {
    "blanker_pulses": case_blanker_pulses,
    "blanker_mid_pulse": case_blanker_mid_pulse,
    "blanker_reset": case_blanker_reset,
    "blanker_random": case_blanker_random,
    "blanker_recover_reset": case_blanker_recover_reset,
    "blanker_recover_step": case_blanker_recover_step,
    "blanker_recover_shift": case_blanker_recover_shift,
    "blanker_dme_recovery": case_blanker_dme_recovery,
    "blanker_enable_trains": case_blanker_enable_trains,
    "blanker_window": case_blanker_window,
    "notch_tones": case_notch_tones,
    "notch_settings": case_notch_settings,
    "notch_reset": case_notch_reset,
    "notch_full_scale": case_notch_full_scale,
    "notch_window": case_notch_window,
}


# Log and comparison

def parse(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                entries.append(fields)
    return entries


def hex_signed(text):
    value = int(text, 16)
    return value - 64 if value & 32 else value


class Checker:
    def __init__(self, unit, recovery=None, enable_trains=None):
        self.unit = unit
        self.recovery = recovery
        self.enable_trains = enable_trains
        self.errors = []
        self.checked = {"samples": 0, "samples against the project model": 0, "reads": 0, "writes": 0,
                        "events": 0, "writes while blanking": 0, "resets while blanking": 0}

    def fail(self, text):
        if len(self.errors) < 20:
            print("MISMATCH:", text)
        self.errors.append(text)

    def run(self, entries):
        segments = {}
        for fields in entries:
            segments.setdefault(int(fields[1]), []).append(fields)
        # segments that a reset ended
        self.segment_ends = set(sorted(segments)[:-1])
        for segment in sorted(segments):
            if self.unit == 0:
                self.blanker_segment(segment, segments[segment])
            else:
                self.notch_segment(segment, segments[segment])

    def blanker_segment(self, segment, entries):
        periods = {}
        writes = {}
        reads = {}
        events = []
        shadow = {regs.BLANK_CTRL: 0, regs.BLANK_THRESHOLD: 0, regs.BLANK_GUARD: 0}
        masks = {regs.BLANK_CTRL: regs.BLANK_CTRL_MASK, regs.BLANK_THRESHOLD: regs.BLANK_THRESHOLD_MASK,
                 regs.BLANK_GUARD: regs.BLANK_GUARD_MASK}
        for fields in entries:
            kind = fields[0]
            if kind == "P":
                periods[int(fields[2])] = fields
            elif kind == "W":
                offset = int(fields[4], 16) & 0x1F
                value = int(fields[5], 16)
                error = int(fields[6])
                read_only = offset in (regs.BLANK_DUTY, regs.BLANK_DUTY_SEQ, regs.BLANK_STATUS)
                self.checked["writes"] += 1
                if read_only and error:
                    self.checked["writes refused"] = self.checked.get("writes refused", 0) + 1
                if error != read_only:
                    self.fail(f"segment {segment}: write of {offset:#x} answered error {error}")
                if not read_only:
                    writes.setdefault(int(fields[2]) + 2, []).append((offset, value))
                    if offset in shadow:
                        shadow[offset] = value & masks[offset]
            elif kind == "R":
                offset = int(fields[4], 16) & 0x1F
                reads.setdefault(int(fields[2]), []).append(
                    (int(fields[3]), offset, int(fields[5], 16), int(fields[6]), dict(shadow)))
            elif kind == "E":
                events.append(int(fields[2]))
        model = Blanker()
        plain = Blanker(run_max=None)
        excess_peak = 0
        plain_flags = []
        for t in range(max(periods) + 1 if periods else 0):
            fields = periods.get(t)
            if fields is None:
                self.fail(f"segment {segment}: period {t} missing from the log")
                return
            sample = (hex_signed(fields[3]), hex_signed(fields[4]), fields[5] == "1")
            for offset, value in writes.get(t, []):
                self.checked["writes while blanking"] += model.blanking(t)
                model.write(offset, value)
                plain.write(offset, value)
            before = model.live()
            presented = model.period(t, sample)
            after = model.live()
            plain_flags.append(plain.period(t, sample)[2])
            excess_peak = max(excess_peak, model.excess)
            logged = (hex_signed(fields[6]), hex_signed(fields[7]), fields[8] == "1")
            self.checked["samples"] += 1
            if logged != presented:
                self.fail(f"segment {segment} period {t}: presented {logged}, reference {presented}")
            for phase, offset, data, error, controls in reads.get(t, []):
                self.checked["reads"] += 1
                expected = controls.get(offset)
                if expected is None:
                    expected = (after if phase == 7 else before)[offset]
                if error or data != expected:
                    self.fail(f"segment {segment} period {t} phase {phase}: read {offset:#x} gave {data:#x} "
                              f"error {error}, reference {expected:#x}")
        self.checked["events"] += len(events)
        if excess_peak >= defs.BLANK_RUN_MAX:
            self.checked["recovery segments"] = self.checked.get("recovery segments", 0) + 1
        if events != model.events:
            self.fail(f"segment {segment}: saturation events at {events}, reference {model.events}")
        if periods and segment in self.segment_ends and model.blanking(max(periods)):
            self.checked["resets while blanking"] += 1
        if self.recovery:
            self.recovery_checks(segment, periods, plain_flags, excess_peak)
        if self.enable_trains:
            self.training_checks(segment, periods, writes)
        self.project_blanker(segment, periods, writes, events)

    def recovery_checks(self, segment, periods, plain_flags, excess_peak):
        """Blanked share of the logged output, against limits that follow from the noise statistics."""
        flags = np.array([periods[t][8] == "1" for t in range(len(plain_flags))])
        plain_flags = np.array(plain_flags)
        self.checked["recovery checks"] = self.checked.get("recovery checks", 0)
        rule = self.recovery
        if rule.get("never"):
            # the rule never acted, so the output is that of a blanker without it
            self.checked["recovery checks"] += 2
            if excess_peak >= defs.BLANK_RUN_MAX:
                self.fail(f"segment {segment}: the excess count reached {excess_peak} under DME pulses")
            if not np.array_equal(flags, plain_flags):
                first = int(np.argmax(flags != plain_flags))
                self.fail(f"segment {segment} period {first}: the recovery rule changed the blanking of DME pulses")
            print(f"DME case: excess count peak {excess_peak} of {defs.BLANK_RUN_MAX}, "
                  f"blanked share {flags[defs.BLANK_DELAY:].mean():.4f}")
            return
        late = flags[rule["after"]:]
        stuck = plain_flags[rule["stuck_from"]:]
        self.checked["recovery checks"] += 2
        # the recovered blanker cuts only the rare noise peaks, far below 10 %
        if late.mean() > 0.10:
            self.fail(f"segment {segment}: {late.mean():.3f} of the samples after {rule['after']} still blanked")
        # without the rule the same input stays blanked
        if stuck.mean() < 0.90:
            self.fail(f"segment {segment}: without the rule only {stuck.mean():.3f} is blanked, "
                      "so the case does not need the rule")
        if "quiet_before" in rule:
            low, high = rule["quiet_before"]
            self.checked["recovery checks"] += 1
            if flags[low:high].mean() > 0.10:
                self.fail(f"segment {segment}: {flags[low:high].mean():.3f} blanked while the estimate was right")
        print(f"recovery: blanked share {late.mean():.4f} after period {rule['after']}, "
              f"{stuck.mean():.4f} without the rule, excess count peak {excess_peak}")

    def training_checks(self, segment, periods, writes):
        """Blanking around the training periods, judged from the input alone.

        The training periods follow from the control writes by the specification's rule. No
        crossing can fall before a training period ends, so only samples that a later crossing's
        pre-guard reaches may be blanked before then. After it, every blanked sample must lie in
        the guards of a sample well above the noise (a real crossing), and every pulse is blanked.
        """
        rule = self.enable_trains
        pre, post = rule["pre"], rule["post"]
        count = max(periods) + 1
        power = np.array([hex_signed(periods[t][3]) ** 2 + hex_signed(periods[t][4]) ** 2 for t in range(count)])
        # output flag of input sample j, presented in period j + BLANK_DELAY
        samples = count - defs.BLANK_DELAY
        flags = np.array([periods[j + defs.BLANK_DELAY][8] == "1" for j in range(samples)])

        # Training periods and the spans in which nothing may be blanked
        enable = 0
        quiet = []
        cleared = 0
        for period in sorted(writes):
            for offset, value in writes[period]:
                if offset != regs.BLANK_CTRL:
                    continue
                rising = value & 1 and not enable
                if not value & 1 and enable:
                    cleared = period + post + 1
                if rising or value >> regs.BLANK_TRAIN & 1:
                    length = 4 << ((value >> regs.BLANK_SHIFT_LSB) & 0xF)
                    quiet.append((cleared, period + length - pre))
                    print(f"training from period {period} for {length} periods")
                enable = value & 1
        trained = np.zeros(samples, bool)
        for low, high in quiet:
            trained[low:high] = True
            self.checked["training spans"] = self.checked.get("training spans", 0) + 1
            if flags[low:high].any():
                first = low + int(np.argmax(flags[low:high]))
                self.fail(f"segment {segment}: sample {first} blanked before the training from {low} ended")

        # Real crossings: at least three quarters of the threshold over the true noise power
        real = power[:samples] * 16 > 0.75 * rule["threshold"] * 16 * rule["noise_power"]
        covered = np.zeros(samples, bool)
        for centre in np.flatnonzero(real):
            covered[max(centre - pre, 0):centre + post + 1] = True
        stray = flags & ~covered & ~trained
        self.checked["samples judged from the input"] = self.checked.get("samples judged from the input", 0) + \
            int((~trained).sum())
        if stray.any():
            self.fail(f"segment {segment}: {int(stray.sum())} samples blanked outside every real crossing's "
                      f"guards, the first {int(np.argmax(stray))}")
        for centre in rule["centres"]:
            if centre < samples and not trained[centre]:
                self.checked["pulses"] = self.checked.get("pulses", 0) + 1
                if not flags[centre]:
                    self.fail(f"segment {segment}: the pulse centred on sample {centre} is not blanked")
            elif centre < samples:
                self.checked["pulses in training"] = self.checked.get("pulses in training", 0) + 1
        pulse_zone = np.zeros(samples, bool)
        for centre in np.flatnonzero(rule["pulse"][:samples]):
            pulse_zone[max(centre - pre, 0):centre + post + 1] = True
        # Noise alone crosses with a chance of about exp(-T) per sample when the estimate is right,
        # and each crossing blanks its guards. An estimate that starts far too low blanks far more.
        share = float(flags[~pulse_zone & ~trained].mean())
        limit = 2 * (pre + post + 1) * math.exp(-rule["threshold"])
        if share > limit:
            self.fail(f"segment {segment}: {share:.4f} of the samples away from the pulses blanked, "
                      f"more than {limit:.4f}")
        print(f"enable trains: {share:.4f} of the samples away from the pulses blanked after training")

    def project_blanker(self, segment, periods, writes, events):
        """The same segment through the project model's blanker."""
        count = max(periods) + 1 if periods else 0
        x_i = [hex_signed(periods[t][3]) for t in range(count)]
        x_q = [hex_signed(periods[t][4]) for t in range(count)]
        flag = [periods[t][5] == "1" for t in range(count)]
        project_writes = [dme.BlankerWrite(period, offset, value)
                          for period, entries in writes.items() for offset, value in entries]
        y_i, y_q, y_flag, trace = dme.Blanker().run(x_i, x_q, flag, count, project_writes)
        for t in range(count):
            logged = (hex_signed(periods[t][6]), hex_signed(periods[t][7]), periods[t][8] == "1")
            expected = (int(y_i[t]), int(y_q[t]), bool(y_flag[t]))
            self.checked["samples against the project model"] += 1
            if logged != expected:
                self.fail(f"segment {segment} period {t}: presented {logged}, project model {expected}")
        if events != list(trace.saturation_events):
            self.fail(f"segment {segment}: saturation events at {events}, project model {trace.saturation_events}")

    def notch_segment(self, segment, entries):
        periods = {}
        ctrls = {}
        freq_writes = {}
        reads = {}
        shadow = [0, 0]
        for fields in entries:
            kind = fields[0]
            if kind == "P":
                periods[int(fields[2])] = fields
            elif kind == "W":
                offset = int(fields[4], 16) & 0x1F
                value = int(fields[5], 16)
                error = int(fields[6])
                self.checked["writes"] += 1
                if error != (offset >= 0x10):
                    self.fail(f"segment {segment}: write of {offset:#x} answered error {error}")
                if offset >= 0x10:
                    self.checked["writes refused"] = self.checked.get("writes refused", 0) + error
                    continue
                section = offset >> 3
                m = int(fields[2])
                if offset & 4:
                    freq_writes[(m, section)] = value
                else:
                    ctrls[(m + 2, section)] = value
                    shadow[section] = value & regs.NOTCH_CTRL_MASK
            elif kind == "R":
                offset = int(fields[4], 16) & 0x1F
                reads.setdefault(int(fields[2]), []).append(
                    (offset, int(fields[5], 16), int(fields[6]), list(shadow)))
        model = Notch()
        previous = (0, 0, True)
        for t in range(max(periods) + 1 if periods else 0):
            fields = periods.get(t)
            if fields is None:
                self.fail(f"segment {segment}: period {t} missing from the log")
                return
            sample = (hex_signed(fields[3]), hex_signed(fields[4]), fields[5] == "1")
            logged = (hex_signed(fields[6]), hex_signed(fields[7]), fields[8] == "1")
            # the output presented in period t comes from the input of period t - 2
            self.checked["samples"] += 1
            if logged != previous:
                self.fail(f"segment {segment} period {t}: presented {logged}, reference {previous}")
            out = model.period(t, sample, (ctrls.get((t, 0)), ctrls.get((t, 1))),
                               (freq_writes.get((t, 0)), freq_writes.get((t, 1))))
            freqs = model.freqs(t)
            for offset, data, error, controls in reads.get(t, []):
                self.checked["reads"] += 1
                if offset >= 0x10:
                    if not error or data:
                        self.fail(f"segment {segment} period {t}: read of {offset:#x} gave {data:#x}, error {error}")
                    continue
                section = offset >> 3
                allowed = [controls[section]] if not offset & 4 else [f for f in freqs[section] if f is not None]
                if error or data not in allowed:
                    self.fail(f"segment {segment} period {t}: read {offset:#x} gave {data:#x}, "
                              f"reference {[hex(a) for a in allowed]}")
            previous = out
        self.project_notch(segment, periods, ctrls, freq_writes)

    def project_notch(self, segment, periods, ctrls, freq_writes):
        """The same segment through the project model's notch chain."""
        count = max(periods) + 1 if periods else 0
        x_i = np.array([hex_signed(periods[t][3]) for t in range(count)], dtype=np.int64)
        x_q = np.array([hex_signed(periods[t][4]) for t in range(count)], dtype=np.int64)
        flag = np.array([periods[t][5] == "1" for t in range(count)], dtype=bool)
        writes = [project_notch.NotchWrite(period, section, False, value) for (period, section), value in ctrls.items()]
        writes += [project_notch.NotchWrite(m + 2, section, True, value) for (m, section), value in freq_writes.items()]
        y_i, y_q, y_flag, _ = project_notch.notch_chain(x_i, x_q, flag, count, writes)
        for t in range(count):
            logged = (hex_signed(periods[t][6]), hex_signed(periods[t][7]), periods[t][8] == "1")
            expected = (int(y_i[t]), int(y_q[t]), bool(y_flag[t]))
            self.checked["samples against the project model"] += 1
            if logged != expected:
                self.fail(f"segment {segment} period {t}: presented {logged}, project model {expected}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--two-state", type=int, default=None)
    parser.add_argument("--input", type=int, default=1, choices=range(6), help="the unit's input number")
    args = parser.parse_args()
    build = Path(os.environ.get("BUILD", "build"))
    if not build.is_absolute():
        build = ROOT / build
    name = f"front_{args.case}_s{args.seed}" + (f"_x{args.two_state}" if args.two_state is not None else "")
    if args.input != 1:
        name += f"_i{args.input}"
    work = build / "sim" / name
    Case.input_index = args.input
    case = CASES[args.case](args.seed)
    end = case.files(work)
    rtl = Path(os.environ.get("RTL_DIR", ROOT / "rtl"))
    if not rtl.is_absolute():
        rtl = ROOT / rtl
    unit_sources = ([str(rtl / "front" / "jnd_blanker.v"), str(rtl / "checkers" / "jnd_blanker_chk.sv"),
                     str(BENCH / "blanker_binds.sv")] if case.unit == 0 else
                    [str(rtl / "front" / "jnd_notch_section.v"), str(rtl / "front" / "jnd_notch.v"),
                     str(rtl / "checkers" / "jnd_notch_chk.sv"), str(rtl / "checkers" / "jnd_notch_binds.sv")])
    command = [str(ROOT / "tools" / "sim.sh"), "--top", "tb_front_unit", "--seed", str(args.seed),
               "--build", str(work)]
    if args.two_state is not None:
        command += ["--two-state", str(args.two_state)]
    command += ["--", f"+incdir+{rtl / 'include'}", "-F", str(rtl / "jnd_lib.f"), f"-GUNIT={case.unit}",
                f"-GINPUT={args.input}",
                *unit_sources, str(BENCH / "tb_front_unit.sv"), f"+samples={work / 'samples.hex'}",
                f"+ops={work / 'ops.hex'}", f"+log={work / 'unit.log'}", f"+watchdog={end + 20000}"]
    env = dict(os.environ)
    env["TWO_STATE_MODULE"] = "jnd_blanker" if case.unit == 0 else "jnd_notch"
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    (work / "sim.log").write_text(result.stdout + result.stderr)
    passed_line = any(line.startswith("TEST PASSED") for line in result.stdout.splitlines())
    if result.returncode != 0 or not passed_line:
        print(result.stdout[-3000:] + result.stderr[-3000:])
        print(f"TEST FAILED: {name}: the simulation did not pass (exit {result.returncode})")
        return 1
    checker = Checker(case.unit, getattr(case, "recovery", None), getattr(case, "enable_trains", None))
    checker.run(parse(work / "unit.log"))
    summary = ", ".join(f"{count} {what}" for what, count in checker.checked.items())
    needs = {"blanker_mid_pulse": ["writes while blanking"], "blanker_reset": ["resets while blanking"],
             "blanker_enable_trains": ["training spans", "pulses", "pulses in training"]}
    for what in needs.get(args.case, []) + getattr(case, "needs", []):
        if checker.checked.get(what, 0) == 0:
            checker.fail(f"the case never reached its condition ({what})")
    if checker.errors or checker.checked["samples"] == 0:
        print(f"TEST FAILED: {name}: {len(checker.errors)} mismatches ({summary})")
        return 1
    print(f"TEST PASSED: {name}: {summary} match the reference")
    return 0


if __name__ == "__main__":
    sys.exit(main())
