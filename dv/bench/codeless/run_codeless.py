#!/usr/bin/env python3
"""Codeless monitor bench: builds a case, runs tb_codeless and checks every
record entry, alarm and register answer against codeless_ref.

Usage: run_codeless.py CASE [--seed N] [--two-state N] [--inputs 6|4]

Honours BUILD (build folder), RTL_DIR (RTL root) and SIM (simulator).
"""

import argparse
import math
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import codeless_ref as ref  # noqa: E402
from jndmodel import defs  # noqa: E402

TAP_LATENCY = defs.TAP_LATENCY
# The front end takes sample n's snapshot in cycle 8n + TAP_LATENCY + 9 and
# decides on it two cycles later, so events before that cycle act before n
DECISION_LAG = TAP_LATENCY + 11
# A write acts on sample n when it is answered before n's step 1, the cycle
# before the decision, and its request comes two cycles before the answer
WRITE_LAG = DECISION_LAG - 3
CODE_LEN = 100
CHIP_RATIO = 2.5
MAX_INPUTS = defs.MAX_INPUTS
FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        print("FAIL: " + message)


def pack_tap(tap):
    value = tap.phase & ref.M48
    value |= (tap.rate & ref.M48) << defs.TAP_CARR_RATE_LSB
    value |= tap.chip << defs.TAP_CHIP_LSB
    value |= tap.frac << defs.TAP_CODE_FRAC_LSB
    value |= tap.code_rate << defs.TAP_CODE_RATE_LSB
    value |= int(tap.epoch) << defs.TAP_EPOCH_LSB
    value |= tap.state << defs.TAP_STATE_LSB
    value |= tap.gen << defs.TAP_GEN_LSB
    value |= tap.input << defs.TAP_INPUT_LSB
    return value


class AidTap(ref.Tap):
    __slots__ = ("code_rate",)


class Case:
    """Signal, aiding channel and events of one bench case."""

    def __init__(self, name, seed, inputs):
        self.name = name
        self.inputs = inputs        # NUM_INPUTS of the build
        self.rng = np.random.default_rng(seed)
        self.samples = 26000
        self.ready_gap = 8
        self.writes = []        # (sample, phase, offset, value)
        self.resets = []        # (sample, cycles)
        self.lock_losses = []   # sample, or (sample, cycle in the sample, channel)
        self.stops = []         # (first sample idle, first sample active again)
        self.restarts = []      # epoch-boundary samples where the generation changes
        self.code_rate = 0.0251237
        self.carr_rate = 0.0123
        self.signal_amp = 4.0
        self.noise = 5.0
        self.true_code_offset = 0.0
        self.true_carr_offset = 0.0
        self.echo = None        # (delay in monitored chips, relative amplitude)
        self.present = True
        self.blank_every = 0
        self.half = 4
        self.cos = False
        self.regs = {}
        self.min_records = 1
        self.aid_channel = 13
        self.second_channel = None  # a second aiding channel, on the first one's epochs
        self.end_writes = []        # (register, integration end, side of the end)
        self.read_samples = []      # first samples of the status reads, if not the default
        self.refuse = []            # records the DMA refuses, by their order since reset
        self.signal_input = None    # the only input with the component, or None for all
        self.reads = []             # (sample, offset) of extra register reads
        self.refused_writes = []    # samples of MON_AID writes that must be refused

    def program(self, sample, offset, value, phase=3):
        self.writes.append((sample, phase, offset, value))


def default_regs(case, pll=True, sll=True, length=1):
    return {
        ref.AID: case.aid_channel,
        ref.CHIP_RATIO: int(CHIP_RATIO * 4096),
        ref.CARR_RATIO: 0x8000,
        ref.CODE_OFFSET: 0,
        ref.CARR_OFFSET: 0,
        ref.SPACING: int(0.0125 * 2 ** 32),
        ref.SUBCARRIER: case.half | (0x100 if case.cos else 0),
        ref.PLL_K1: (16384 & 0xFFFF) | (16 << 16),
        ref.PLL_K2: (8192 & 0xFFFF) | (2 << 16),
        ref.SLL_K1: 3500,
        ref.SLL_TAP: 4,
        ref.PRES_THR: 64,
        ref.ASYM_THR: 30,
        ref.POWER_MIN: 0,
        ref.ALARM_MASK: 0x1F,
        ref.CTRL: 1 | (int(pll) << 1) | (int(sll) << 2) | (length << 8),
    }


def enable(case, sample, regs):
    for offset in sorted(regs):
        if offset != ref.CTRL:
            case.program(sample, offset, regs[offset])
        sample += 1
    case.program(sample, ref.CTRL, regs[ref.CTRL])


def build_case(name, seed, inputs):
    case = Case(name, seed, inputs)
    if name == "basic":
        # Loops closed, pull-in from a code and a carrier offset
        case.true_code_offset = 0.04
        case.true_carr_offset = 0.07
        case.samples = 38000
        enable(case, 40, default_regs(case))
        case.min_records = 8
    elif name == "long":
        # Three-epoch integrations, cosine subcarrier, a carrier ratio off 1.0
        case.cos = True
        case.half = 6
        case.samples = 30000
        case.aid_channel = 63
        regs = default_regs(case, length=3)
        regs[ref.CARR_RATIO] = 0x8004
        regs[ref.CARR_OFFSET] = 0x1000_0000
        regs[ref.CODE_OFFSET] = (1 << 32) - int(0.03 * 2 ** 32)
        regs[ref.SUBCARRIER] |= 2 << 16
        regs[ref.SPACING] = int(0.0083 * 2 ** 32)
        enable(case, 40, regs)
        case.blank_every = 37
        case.min_records = 2
    elif name == "spoof_absent":
        # Only noise where the monitored component should be
        case.present = False
        enable(case, 40, default_regs(case, pll=False, sll=False))
        case.min_records = 5
    elif name == "spoof_echo":
        # A delayed copy of the monitored component skews the shape
        case.echo = (0.06, 0.6)
        enable(case, 40, default_regs(case, pll=False, sll=False))
        case.min_records = 5
    elif name == "aiding_events":
        # Stop and start of the aiding channel, a restart with a new
        # generation, a loss of lock, and a reprogramming mid-integration
        case.samples = 44000
        case.aid_channel = 15
        enable(case, 40, default_regs(case))
        case.stops.append((9100, 9700))
        epochs = [n for n, tap in enumerate(make_stimulus(case, taps_only=True)) if tap.epoch]
        case.restarts.append(epochs[epochs.index(9700) + 2])
        case.lock_losses.append(epochs[epochs.index(9700) + 4] + 20)
        case.program(epochs[epochs.index(9700) + 6] + 1500, ref.SPACING, int(0.011 * 2 ** 32))
        case.program(epochs[epochs.index(9700) + 8] + 1500, ref.PLL_K1, (8000 & 0xFFFF) | (16 << 16))
        case.min_records = 5
    elif name == "loss_on_start":
        # Losses of lock reported in the decision cycle of a run's first
        # sample: once where the run starts from waiting, once where a
        # MON_AID write moves the run to the second channel on an epoch that
        # both channels share. Both belong to the new run's first integration.
        case.code_rate = 0.25
        # ends where the record of the epoch at 11852 is out
        case.samples = 12100
        case.second_channel = 42
        regs = default_regs(case)
        enable(case, 40, regs)
        epochs = [n for n, tap in enumerate(make_stimulus(case, taps_only=True)) if tap.epoch]
        begin = next(n for n in epochs if n >= 40 + len(regs) + 1)
        case.lock_losses.append((begin, DECISION_LAG, case.aid_channel))
        switch = epochs[epochs.index(begin) + 8]
        case.program(switch - 2, ref.AID, case.second_channel)
        case.lock_losses.append((switch, DECISION_LAG, case.second_channel))
        case.loss_starts = (begin, switch)
        # Either side of the decision cycle of a plain integration end: the
        # cycle before marks the integration that ends, the cycle itself the
        # one that begins
        before, on = epochs[epochs.index(begin) + 4], epochs[epochs.index(switch) + 4]
        case.lock_losses.append((before, DECISION_LAG - 1, case.aid_channel))
        case.lock_losses.append((on, DECISION_LAG, case.second_channel))
        case.loss_ends = ((before, True), (on, False), (epochs[epochs.index(on) + 1], True))
        # status and counters read between a record and the next end
        case.read_samples = [begin + 650, switch + 650, switch + 1850]
        case.min_records = 6
    elif name == "loss_end_write":
        # Integrations marked by a loss of lock and a run setting written so
        # that m + 2 is the end sample, one after it and two after it. The
        # first is abandoned without a record. The others end before m + 2,
        # so they still give their marked records, and the new run waits for
        # m + 2.
        case.code_rate = 0.25
        # ends where the record of the epoch at 9452 is out
        case.samples = 9700
        regs = default_regs(case)
        enable(case, 40, regs)
        epochs = [n for n, tap in enumerate(make_stimulus(case, taps_only=True)) if tap.epoch]
        begin = next(n for n in epochs if n >= 40 + len(regs) + 1)
        case.marked_ends = []
        for index, side in enumerate((-2, -1, 0)):
            end = epochs[epochs.index(begin) + 4 + 6 * index]
            case.lock_losses.append(end - 300)
            case.program(end + side, ref.SPACING, int((0.011 + 0.001 * index) * 2 ** 32))
            case.marked_ends.append((end, end + side + 2))
        case.read_samples = [end + 250 for end, _ in case.marked_ends]
        case.min_records = 8
    elif name == "reset":
        # Reset in mid-integration, then programming again
        case.samples = 26000
        case.aid_channel = 0
        enable(case, 40, default_regs(case))
        case.resets.append((12500, 37))
        enable(case, 12600, default_regs(case))
        case.min_records = 4
    elif name == "saturation":
        # Large signal with no shift: chip sums clamp before squaring
        case.signal_amp = 30.0
        case.noise = 2.0
        case.code_rate = 0.0050113
        case.samples = 54000
        enable(case, 40, default_regs(case, pll=False, sll=False))
        case.min_records = 2
    elif name == "end_writes":
        # Run-setting writes whose effect point m + 2 lands one sample before,
        # on and one sample after an integration end, for every run setting.
        # The second channel has its epochs where the first has, so a write on
        # the end sample restarts the run on that very sample.
        case.code_rate = 0.25
        # ends on the record of the epoch at 31852
        case.samples = 32100
        case.second_channel = 42
        regs = default_regs(case)
        enable(case, 40, regs)
        second = case.second_channel
        spacing = [int(value * 2 ** 32) for value in (0.011, 0.014, 0.0125)]
        plan = [
            (ref.AID, [second, case.aid_channel | 0x1000 | (3 << 8), second]),
            (ref.CTRL, [0x0103, 0x0105, 0x0107]),
            (ref.CHIP_RATIO, [10244, 10240, 10244]),
            (ref.CARR_RATIO, [0x8004, 0x7FFC, 0x8000]),
            (ref.CODE_OFFSET, [0x0800_0000, 0xF800_0000, 0x1000_0000]),
            (ref.CARR_OFFSET, [0x4000_0000, 0x1000_0000, 0xC000_0000]),
            (ref.SPACING, spacing),
            (ref.SUBCARRIER, [4 | (1 << 16), 4 | 0x100, 4]),
        ]
        epochs = [n for n, tap in enumerate(make_stimulus(case, taps_only=True)) if tap.epoch]
        first = next(index for index, n in enumerate(epochs) if n >= 40 + len(regs) + 2)
        event = 0
        for offset, values in plan:
            for side, value in zip((-1, 0, 1), values):
                # three epochs apart, so the run is in progress at the next end
                end = epochs[first + 2 + 3 * event]
                case.program(end + side - 2, offset, value)
                case.end_writes.append((offset, end, side))
                # status and counters read after the record is out and
                # before the next end, as the record bound and 400-sample
                # epochs allow
                case.read_samples.append(end + 250)
                event += 1
        # A second write answered in the cycle in which the first one's abort
        # is taken: the run restarted on the end sample must still be
        # abandoned at the second write's m + 2
        end = epochs[first + 2 + 3 * event]
        case.program(end - 2, ref.SPACING, spacing[0])
        case.program(end + 2, ref.CARR_OFFSET, 0x2000_0000, phase=WRITE_LAG - 8 * 2)
        case.race_write = (end, end + 4, epochs[first + 3 + 3 * event])
        case.read_samples.append(end + 250)
        case.min_records = 40
    elif name == "record_drops":
        # The symbol FIFO refuses the first record, two in a row and a later
        # one, as a DMA without room for a whole record does. The monitor
        # still offers every entry, counts the refusals and keeps numbering.
        case.samples = 38000
        enable(case, 40, default_regs(case))
        case.refuse = [0, 3, 4, 6]
        case.min_records = 8
    elif name == "own_input":
        # The component is only on input 4 (3 in the four-input build), named
        # by OWN_INPUT, while the aiding channel's own input carries noise.
        # Before the enable, a write with OWN_INPUT clear may name input 7,
        # and one with OWN_INPUT set and an absent input is refused. During
        # the run every absent input is written with OWN_INPUT set: each write
        # is refused, counted, and neither changes MON_AID nor restarts the run.
        case.true_code_offset = 0.04
        case.true_carr_offset = 0.07
        case.samples = 38000
        target = 4 if inputs > 4 else 3
        case.signal_input = target
        own = ref.AID_OWN_INPUT
        case.program(10, ref.AID, case.aid_channel | (7 << 8))
        case.reads.append((12, ref.AID))
        case.program(14, ref.AID, case.aid_channel | own | (7 << 8))
        case.refused_writes.append(14)
        case.reads.append((16, ref.AID))
        regs = default_regs(case)
        regs[ref.AID] = case.aid_channel | own | (target << 8)
        enable(case, 40, regs)
        epochs = [n for n, tap in enumerate(make_stimulus(case, taps_only=True)) if tap.epoch]
        for index, absent in enumerate(range(inputs, 8)):
            sample = epochs[3 + index] + 1500
            case.program(sample, ref.AID, case.aid_channel | own | (absent << 8))
            case.refused_writes.append(sample)
            case.reads.append((sample + 4, ref.AID))
            case.reads.append((sample + 5, ref.REFUSED_COUNT))
        case.min_records = 8
    else:
        raise SystemExit(f"unknown case {name}")
    return case


# ---------------------------------------------------------------------------
# Signal and aiding channel


def make_stimulus(case, taps_only=False):
    """Per sample: the conditioned samples of every input and the aiding tap."""
    rng = case.rng
    n_total = case.samples
    taps = []
    code_rate_reg = int(case.code_rate * 2 ** 30) | 1
    carr_rate = int(case.carr_rate * 2 ** 48)
    frac = 0x1234_5678
    chip = 37
    phase = 0x0123_4567_89AB
    gen = 3
    state = ref.ACTIVE
    epoch_flag = False
    chip_pos = np.zeros(n_total)       # aiding chip phase in chips
    carr_pos = np.zeros(n_total)       # carrier phase in cycles
    stop_ranges = list(case.stops)
    for n in range(n_total):
        for first_idle, back in stop_ranges:
            if n == first_idle:
                state = ref.ACTIVE - 2
                gen = (gen + 1) & 0xFF
            if n == back:
                state = ref.ACTIVE
                gen = (gen + 1) & 0xFF
                chip, frac, epoch_flag = 0, 0x0800_0000, True
        if n in case.restarts:
            gen = (gen + 1) & 0xFF
        tap = AidTap(phase, carr_rate & ref.M48, chip, frac, epoch_flag, state, gen, 1)
        tap.code_rate = code_rate_reg
        taps.append(tap)
        chip_pos[n] = chip + frac / 2 ** 32
        carr_pos[n] = phase / 2 ** 48
        # Advance after the sample
        frac += 4 * code_rate_reg
        carry = frac >> 32
        frac &= ref.M32
        chip += carry
        epoch_flag = False
        if chip >= CODE_LEN:
            chip -= CODE_LEN
            epoch_flag = True
        phase = (phase + carr_rate) & ref.M48
    if taps_only:
        return taps
    # The second channel shares the first one's code timing, with its own
    # carrier, generation and input
    second = []
    for tap in taps:
        other = AidTap((tap.phase + 0x4000_0000_0000) & ref.M48, (tap.rate + 12345) & ref.M48, tap.chip, tap.frac,
                       tap.epoch, tap.state, tap.gen ^ 0x80, 2)
        other.code_rate = tap.code_rate
        second.append(other)
    case.second_taps = second
    # Epoch boundaries where a restart is asked must already be epoch starts
    for sample in case.restarts:
        assert taps[sample].epoch, "restart must fall on an epoch start"

    # Monitored component: BOC with a random code, aligned to the aiding chips
    unwrapped = np.zeros(n_total)
    offset = 0.0
    for n in range(1, n_total):
        step = chip_pos[n] - chip_pos[n - 1]
        if step < -CODE_LEN / 2:
            offset += CODE_LEN
        unwrapped[n] = chip_pos[n] + offset
    code = rng.choice([-1.0, 1.0], size=int(CODE_LEN * CHIP_RATIO))

    def component(delay):
        t = unwrapped * CHIP_RATIO + case.true_code_offset - delay
        index = np.floor(t).astype(np.int64) % len(code)
        frac_t = t - np.floor(t)
        sub_t = frac_t * case.half + (0.5 if case.cos else 0.0)
        sub = 1.0 - 2.0 * (np.floor(sub_t).astype(np.int64) & 1)
        return code[index] * sub

    baseband = component(0.0) if case.present else np.zeros(n_total)
    if case.echo:
        baseband = baseband + case.echo[1] * component(case.echo[0])
    angle = 2 * np.pi * (carr_pos + case.true_carr_offset)
    signal = case.signal_amp * baseband * np.exp(1j * angle)
    noise = case.noise * (rng.standard_normal(n_total) + 1j * rng.standard_normal(n_total))
    total = signal + noise
    # The front end drives an absent input as zeros with the blanked flag
    conds = np.zeros((n_total, MAX_INPUTS, 3), np.int64)
    for k in range(case.inputs):
        scale = 1.0 if k in (1, case.signal_input) else 0.5
        value = total if case.signal_input in (None, k) else noise
        conds[:, k, 0] = np.clip(np.round(value.real * scale), -32, 31)
        conds[:, k, 1] = np.clip(np.round(value.imag * scale), -32, 31)
        if case.blank_every and k == 1:
            conds[::case.blank_every, k, 2] = 1
    conds[:, case.inputs:, 2] = 1
    conds[:, :, 0][conds[:, :, 2] == 1] = 0
    conds[:, :, 1][conds[:, :, 2] == 1] = 0
    return taps, conds


# ---------------------------------------------------------------------------
# Events and the reference


def event_list(case):
    """Bench events by cycle, and the same events for the reference."""
    events = []
    for sample, phase, offset, value in case.writes:
        events.append((8 * sample + phase, "W", offset, value))
    for sample, cycles in case.resets:
        events.append((8 * sample + 1, "X", cycles, 0))
    for loss in case.lock_losses:
        sample, phase, channel = loss if isinstance(loss, tuple) else (loss, 4, case.aid_channel)
        events.append((8 * sample + phase, "L", channel, 0))
    # A few reads of the status and counters, away from everything else
    reads = case.read_samples if case.read_samples else range(1000, case.samples, 3001)
    for sample in reads:
        for offset in (ref.STATUS, ref.RECORD_COUNT, ref.BREAK_COUNT, ref.SLL_TAP, 0x40, ref.DROP_COUNT,
                       ref.REFUSED_COUNT):
            events.append((8 * sample + 5 + 3 * (offset & 0xF), "R", offset, 0))
            sample += 1
    for sample, offset in case.reads:
        events.append((8 * sample + 5, "R", offset, 0))
    for ordinal in case.refuse:
        events.append((0, "F", ordinal, 0))
    events.append((8 * case.samples - 8, "Q", 0, 0))
    events.sort(key=lambda event: event[0])
    return events


def run_reference(case, taps, conds, events):
    monitor = ref.Monitor(case.refuse, case.inputs)
    case.monitor = monitor
    records = []
    answers = []
    pending = sorted(events, key=lambda event: event[0])
    index = 0
    for n in range(case.samples):
        decision = 8 * n + DECISION_LAG
        while index < len(pending) and pending[index][0] < decision:
            cycle, kind, a, b = pending[index]
            if kind == "W" and cycle >= 8 * n + WRITE_LAG:
                break
            answer = cycle + 2
            if kind == "W":
                err = monitor.write(a, b, answer // 8)
                answers.append((answer, int(err), 0))
            elif kind == "R":
                value, err = monitor.read(a)
                answers.append((answer, int(err), value if not err else 0))
            elif kind == "X":
                monitor.reset()
            elif kind == "L":
                monitor.lock_loss(a)
            index += 1
        channels = {case.aid_channel: taps[n]}
        if case.second_channel is not None:
            channels[case.second_channel] = case.second_taps[n]
        cond = [(int(conds[n, k, 0]), int(conds[n, k, 1]), int(conds[n, k, 2])) for k in range(MAX_INPUTS)]
        record = monitor.sample(n, channels.get, cond)
        if record:
            records.append(record)
    return records, answers


# ---------------------------------------------------------------------------
# Files, simulation and checks


def write_files(case, work, taps, conds, events):
    with open(os.path.join(work, "samples.txt"), "w") as handle:
        second = -1 if case.second_channel is None else case.second_channel
        handle.write(f"{case.samples} {case.aid_channel} {case.ready_gap} {second}\n")
        for n in range(case.samples):
            words = []
            for rail in (0, 1):
                value = 0
                for k in range(MAX_INPUTS):
                    value |= (int(conds[n, k, rail]) & 0x3F) << (6 * k)
                words.append(f"{value:09x}")
            blank = sum(int(conds[n, k, 2]) << k for k in range(MAX_INPUTS))
            other = 0 if case.second_channel is None else pack_tap(case.second_taps[n])
            handle.write(f"{words[0]} {words[1]} {blank:x} {pack_tap(taps[n]):050x} {other:050x}\n")
    with open(os.path.join(work, "events.txt"), "w") as handle:
        for cycle, kind, a, b in events:
            handle.write(f"{cycle} {kind} {a} {b}\n")


def simulate(case, work, seed, two_state):
    rtl = os.environ.get("RTL_DIR", "rtl")
    command = ["tools/sim.sh", "--top", "tb_codeless", "--seed", str(seed), "--build", work]
    env = dict(os.environ)
    if two_state:
        command += ["--two-state", str(two_state)]
        env["TWO_STATE_MODULE"] = "jnd_codeless"
    command += ["--", "--timescale", "1ns/1ps", f"+incdir+{rtl}/include", f"+define+TB_NUM_INPUTS={case.inputs}",
                "-F", f"{rtl}/jnd_lib.f",
                f"{rtl}/engine/jnd_engine_lo.v", "-F", f"{rtl}/jnd_codeless.f",
                "-F", f"{rtl}/jnd_codeless_checkers.f",
                "dv/bench/codeless/tb_codeless.sv", f"+case={work}"]
    with open(os.path.join(work, "sim.log"), "w") as log:
        result = subprocess.run(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT)
    text = open(os.path.join(work, "sim.log")).read()
    print("\n".join(line for line in text.splitlines() if "rror" in line or "SIM DONE" in line)[:4000])
    check(result.returncode == 0, f"simulator exit code {result.returncode}")
    check("SIM DONE errors 0" in text, "simulation did not finish cleanly")


def hex_value(text):
    """A logged value, or the text itself when it holds unknown bits."""
    try:
        return int(text, 16)
    except ValueError:
        return text


def read_log(work):
    entries, alarms, answers, drops = [], [], [], []
    path = os.path.join(work, "sim_log.txt")
    if not os.path.exists(path):
        return entries, alarms, answers, drops
    for line in open(path):
        parts = line.split()
        if parts[0] == "E":
            entries.append((int(parts[1]), hex_value(parts[3]), hex_value(parts[2])))
        elif parts[0] == "A":
            alarms.append(int(parts[1]))
        elif parts[0] == "P":
            answers.append((int(parts[1]), hex_value(parts[2]), hex_value(parts[3])))
        elif parts[0] == "D":
            drops.append(int(parts[1]))
    return entries, alarms, answers, drops


def compare(case, records, ref_answers, entries, alarms, answers, drops):
    expected = [(record, index, words) for record in records for index, words in enumerate(record["entries"])]
    check(len(records) >= case.min_records, f"only {len(records)} records expected, the case needs {case.min_records}")
    check(len(entries) == len(expected), f"{len(entries)} entries written, {len(expected)} expected")
    shown = 0
    for (cycle, word0, word1), (record, index, (exp0, exp1)) in zip(entries, expected):
        if (word0, word1) != (exp0, exp1):
            if shown < 6:
                check(False, f"record n_end {record['n_end']} entry {index}: got {word0} {word1}, "
                             f"expected {exp0:016x} {exp1:016x}")
            shown += 1
    check(shown == 0, f"{shown} entries differ")

    # Entry 0 of each record within the bound of its n_end, alarms the cycle after
    firsts = [cycle for cycle, word0, _ in entries if isinstance(word0, int) and (word0 >> 48) & 0xFF == 0]
    for record, cycle in zip(records, firsts):
        latency = cycle - 8 * record["n_end"]
        check(latency <= defs.MON_RECORD_BOUND, f"record of n_end {record['n_end']} after {latency} cycles")
    expected_alarms = [cycle + 1 for record, cycle in zip(records, firsts) if record["alarm"]]
    check(alarms == expected_alarms, f"alarms {alarms[:8]} expected {expected_alarms[:8]}")
    expected_drops = [cycle + 1 for record, cycle in zip(records, firsts) if record["refused"]]
    check(drops == expected_drops, f"refusals in cycles {drops[:8]}, expected {expected_drops[:8]}")

    # Register answers
    check(len(answers) == len(ref_answers), f"{len(answers)} answers, {len(ref_answers)} expected")
    for got, want in zip(answers, ref_answers):
        if got != want:
            check(False, f"answer {got} expected {want}")
            break
    worst = max((cycle - 8 * record["n_end"] for record, cycle in zip(records, firsts)), default=0)
    print(f"records {len(records)}, entries {len(entries)}, alarms {len(alarms)}, worst entry-0 latency {worst}")


def case_checks(case, records):
    """What each case is about, on the reference's records (equal to the design's when they match)."""
    flags = [record["flags"] for record in records]
    tail = records[-3:]
    if case.name == "basic":
        check(all(abs(record["ep16"]) < 2500 for record in tail), f"PLL not pulled in: eP16 {[r['ep16'] for r in tail]}")
        check(all(abs(record["es16"]) < 5000 for record in tail), f"SLL not pulled in: eS16 {[r['es16'] for r in tail]}")
        check(all(flag & 3 == 0 for flag in flags[2:]), f"quality flags raised on a clean signal: {flags}")
    if case.name == "spoof_absent":
        check(all(flag & 1 for flag in flags), f"ABSENT not raised: {flags}")
    if case.name == "spoof_echo":
        check(all(flag & 2 for flag in flags), f"ASYMMETRY not raised: {flags}")
        check(not any(flag & 1 for flag in flags), f"ABSENT raised with the component present: {flags}")
    if case.name == "record_drops":
        refused = [index for index, record in enumerate(records) if record["refused"]]
        check(refused == case.refuse, f"records refused {refused}, the case asks for {case.refuse}")
        check(case.monitor.drop_count == len(case.refuse),
              f"reference drop count {case.monitor.drop_count} after {len(case.refuse)} refusals")
    if case.name == "saturation":
        check(all(flag & 8 for flag in flags), f"SATURATED not raised: {flags}")
    if case.name == "own_input":
        log = case.monitor.log
        check(all(abs(record["ep16"]) < 2500 for record in tail), f"PLL not pulled in: eP16 {[r['ep16'] for r in tail]}")
        check(all(flag & 1 == 0 for flag in flags[2:]), f"ABSENT raised with the component on the own input: {flags}")
        check([sample for kind, sample in log if kind == "refused"] == case.refused_writes,
              f"refused writes at {[s for k, s in log if k == 'refused']}, the case asks for {case.refused_writes}")
        check(case.monitor.refused_count == len(case.refused_writes),
              f"reference refused count {case.monitor.refused_count} after {len(case.refused_writes)} refusals")
        check(not any(kind in ("abort", "break") for kind, sample in log if sample > 40 + 20),
              f"a refused write abandoned the run: {log}")
    if case.name == "aiding_events":
        check(any(flag & 16 for flag in flags), f"AID_LOCK_LOST never raised: {flags}")
    if case.name == "loss_end_write":
        log = case.monitor.log
        ends = {record["n_end"]: record["flags"] for record in records}
        for end, point in case.marked_ends:
            if point == end:
                check(end not in ends and ("abort", end) in log, f"the write taking effect on the end {end} abandons no run")
                continue
            check(end in ends and ends[end] & 16 != 0, f"the marked integration ending on {end} gives no marked record")
            check(("start", end) not in log, f"a run starts on {end}, before the write's m + 2 {point}")
    if case.name == "loss_on_start":
        log = case.monitor.log
        for start in case.loss_starts:
            check(("start", start) in log, f"no run starts on {start}: {log}")
            marked = [record for record in records if record["n_end"] > start][:1]
            check(bool(marked) and marked[0]["flags"] & 16 != 0,
                  f"the first integration of the run started on {start} is not marked {flags}")
        ends = {record["n_end"]: record["flags"] for record in records}
        for end, marked in case.loss_ends:
            check(end in ends and bool(ends[end] & 16) == marked,
                  f"the integration ending on {end} is {'not ' if marked else ''}marked")
    if case.name == "end_writes":
        log = case.monitor.log
        ends = {record["n_end"] for record in records}
        check(not any(kind == "break" for kind, _ in log), f"a write counted as a break: {log}")
        for offset, end, side in case.end_writes:
            point = end + side
            name = f"write of {offset:#04x} taking effect on {point} (integration end {end})"
            check(("abort", point) in log, f"{name} abandons no run")
            check((end in ends) == (side > 0), f"{name}: the record of that end is {'missing' if side > 0 else 'written'}")
            if side <= 0:
                check(("start", end) in log, f"{name}: the run does not start again on the end sample")
        end, abort, restart = case.race_write
        check([("abort", end), ("start", end), ("abort", abort), ("start", restart)] ==
              [event for event in log if end <= event[1] <= restart],
              f"a write in the cycle that takes an abort is lost: {[e for e in log if end <= e[1] <= restart]}")
    for record in records:
        print(f"  n_end {record['n_end']:6d} flags {record['flags']:02x} eP16 {record['ep16']:6d} "
              f"eS16 {record['es16']:6d} tau {record['tau']:08x} M_P {record['mags'][10]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--two-state", type=int, default=0)
    parser.add_argument("--ref-only", action="store_true")
    parser.add_argument("--inputs", type=int, choices=(4, 6), default=6)
    args = parser.parse_args()

    build = os.environ.get("BUILD", "build")
    suffix = f"_s{args.seed}" + (f"_x{args.two_state}" if args.two_state else "") + \
        (f"_i{args.inputs}" if args.inputs != 6 else "")
    work = os.path.abspath(os.path.join(ROOT, build, "codeless", args.case + suffix))
    os.makedirs(work, exist_ok=True)

    case = build_case(args.case, args.seed, args.inputs)
    taps, conds = make_stimulus(case)
    events = event_list(case)
    records, ref_answers = run_reference(case, taps, conds, events)
    case_checks(case, records)
    if not args.ref_only:
        write_files(case, work, taps, conds, events)
        simulate(case, work, args.seed, args.two_state)
        entries, alarms, answers, drops = read_log(work)
        compare(case, records, ref_answers, entries, alarms, answers, drops)
    if FAILURES:
        print(f"TEST FAILED: {len(FAILURES)} failures")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
