#!/usr/bin/env python3
"""Loop bench runner: builds a command stream, runs tb_loop and checks what comes out.

Usage: run_loop.py {sched,jitter,sync,cases,dd_rand,dd_mixed,dd_bandwidth,dd_envelope,dd_envelope_sweep,e6_sync}
       [--seed N]

Expected updates and symbols come from the model's loop (jndmodel.loop), which
is written from doc/loop.rst. Honours BUILD (build folder) and RTL_DIR (RTL root).
"""

import argparse
import json
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

from jndmodel import defs  # noqa: E402
from jndmodel import loop as model_loop  # noqa: E402
from jndmodel import multipath  # noqa: E402
from jndmodel.records import DumpRecord, Update  # noqa: E402
from jndmodel.loop import PULL_IN, SYNC, LOCKED  # noqa: E402

SAMPLES_PER_MS = 56250


class LoopRef:
    """The model's loop for all 64 channels: dump() gives (update dict or None,
    symbol words (w0, w1) or None, lock-loss flag)."""

    def __init__(self):
        self.profiles = [[0] * 16 for _ in range(8)]
        self.states = [model_loop.LoopState() for _ in range(64)]
        self.sec_words = [0] * 128

    def write_profile(self, profile, word, value):
        self.profiles[profile][word] = value & 0xFFFFFFFF

    def reset(self):
        self.states = [model_loop.LoopState() for _ in range(64)]

    def dump(self, record):
        events = []
        update, symbol, state = model_loop.step(record, self.states[record.channel], self.profiles[record.profile],
                                                self.sec_words, events)
        self.states[record.channel] = state
        self.last_events = events
        loss = any(event[0] == "lock_loss" for event in events)
        return (update.__dict__ if update else None), (tuple(symbol["words"]) if symbol else None), loss

    def debug_words(self, channel):
        """Words 13 and 24 of the debug window."""
        st = self.states[channel]
        word13 = (st.ladder | (int(st.prev is not None) << 2) | (st.sync_pol << 3) | (st.sync_poff << 4)
                  | (st.sync_doff << 11) | (st.count << 18))
        return [word13, int(st.valid)]

    def dd_debug_word(self, channel):
        """Word 25 of the debug window: DDU and DN."""
        st = self.states[channel]
        return st.ddu | (st.dn << 8)

    def fell_back(self):
        return any(event[0] == "dd_fallback" for event in self.last_events)


def discriminator(i, q):
    """Two-quadrant PLL discriminator of doc/loop.rst, in cycles."""
    return model_loop.fold(model_loop.cordic(i >> 2, q >> 2)[0]) / 2 ** 32

AMPLITUDE = 1 << 20
PROFILE = 0
FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        print("FAIL: " + message)


# ---------------------------------------------------------------------------
# Profile

def word(k, shift):
    return (k & 0xFFFF) | (shift << 16)


def default_profile(sync_thr=100, bit_thr=4, lock_count=10, loss_count=20, lock_k=4):
    """10 Hz third-order PLL at 1 ms, 5 Hz FLL assist, 1 Hz DLL, E5b aiding."""
    return [
        word(18685, 13), word(27950, 5), word(10365, 0),
        word(16296, 12), word(27806, 4),
        word(76, 0), word(0, 0),
        word(8886, 30),
        1 | (3 << 4) | (8 << 8),
        52429 | (lock_k << 16),
        1311,
        lock_count | (loss_count << 8),
        sync_thr | (bit_thr << 8),
        7680 | (5 << 16),
        0, 0,
    ]


# ---------------------------------------------------------------------------
# Simulation

def sim_files():
    rtl = os.environ.get("RTL_DIR", "rtl")
    if not os.path.isabs(rtl):
        rtl = os.path.join(ROOT, rtl)
    files = [os.path.join(rtl, "lib", "jnd_ram_sp.v")]
    files += [os.path.join(rtl, "lib", "sim", name) for name in
              ("fakeram7_64x256.v", "fakeram7_128x64.v", "fakeram_256x64.v", "fakeram7_2048x39.v")]
    files += [os.path.join(rtl, "loop", name) for name in
              ("jnd_cordic.v", "jnd_divider.v", "jnd_loop_sched.v", "jnd_sync_engine.v",
               "jnd_loop_lock.v", "jnd_loop_filter.v", "jnd_loop_disc.v", "jnd_loop_ladder.v",
               "jnd_loop_wb.v", "jnd_loop_dp.v", "jnd_loop.v")]
    files += [os.path.join(rtl, "checkers", "jnd_loop_chk.sv"),
              os.path.join(HERE, "tb_loop_binds.sv"), os.path.join(HERE, "tb_loop.sv")]
    return ["+incdir+" + os.path.join(rtl, "include")] + files


def build_dir(test):
    base = os.environ.get("BUILD", "build")
    if not os.path.isabs(base):
        base = os.path.join(ROOT, base)
    suffix = "" if TWO_STATE is None else "_x%d" % TWO_STATE
    path = os.path.join(base, "loop_bench", test + suffix)
    os.makedirs(path, exist_ok=True)
    return path


TWO_STATE = None


def sim_command(test, seed, cmd_path, out_path, max_cycles):
    extra = ["--two-state", str(TWO_STATE)] if TWO_STATE is not None else []
    return [os.path.join(ROOT, "tools", "sim.sh"), "--top", "tb_loop", "--seed", str(seed),
            "--build", build_dir(test)] + extra + ["--"] + sim_files() + [
        '+define+LOOP_CMD="%s"' % cmd_path, '+define+LOOP_OUT="%s"' % out_path,
        "+define+LOOP_MAX_CYCLES=%d" % max_cycles]


class Bench:
    """Batch mode: collect commands, run once, parse the output."""

    def __init__(self, test, seed=1):
        self.test = test
        self.seed = seed
        self.lines = []

    def profile(self, profile, words):
        for index, value in enumerate(words):
            self.lines.append("P %d %08x" % (profile * 16 + index, value))

    def profile_word(self, profile, index, value):
        self.lines.append("P %d %08x" % (profile * 16 + index, value))

    def sec(self, address, value):
        self.lines.append("S %d %016x" % (address, value))

    def dump(self, record):
        self.lines.append("D %d %s" % (record.channel, record.hex()))

    def wait(self, cycles):
        self.lines.append("W %d" % cycles)

    def quiesce(self):
        self.lines.append("Q")

    def reset(self):
        self.lines.append("X")

    def debug(self, channel, index):
        self.lines.append("G %d %d" % (channel, index))

    def run(self, max_cycles=20000000):
        if MODEL_ONLY:
            return model_events(self.lines)
        folder = build_dir(self.test)
        cmd_path = os.path.join(folder, "cmd.txt")
        out_path = os.path.join(folder, "out.txt")
        with open(cmd_path, "w") as handle:
            handle.write("\n".join(self.lines + ["E"]) + "\n")
        if os.path.exists(out_path):
            os.remove(out_path)
        result = subprocess.run(sim_command(self.test, self.seed, cmd_path, out_path, max_cycles),
                                cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=600)
        log = result.stdout
        with open(os.path.join(folder, "sim.log"), "w") as handle:
            handle.write(log)
        check(result.returncode == 0, "simulation exit code %d (log in %s)" % (result.returncode, folder))
        if result.returncode != 0:
            print(log[-3000:])
        events = parse(open(out_path).read().splitlines() if os.path.exists(out_path) else [])
        check(any(kind == "END" for kind, _, _ in events), "simulation did not reach the end command")
        return events


MODEL_ONLY = False


def model_events(lines):
    """The bench's output as the model alone gives it, for dry runs of a new case. Issues
    are eight cycles apart in channel order and updates 100 cycles after their issue."""
    ref = LoopRef()
    events = []
    cycle = 0
    pending = []
    for line in lines + ["E"]:
        parts = line.split()
        if parts[0] == "P":
            ref.write_profile(int(parts[1]) // 16, int(parts[1]) % 16, int(parts[2], 16))
        elif parts[0] == "S":
            ref.sec_words[int(parts[1])] = int(parts[2], 16)
        elif parts[0] == "D":
            pending.append(DumpRecord.unpack(int(parts[2], 16)))
            events.append(("FULL", cycle, int(parts[1])))
        elif parts[0] == "W":
            cycle += int(parts[1])
        elif parts[0] == "X":
            events.append(("RESET", cycle, None))
            ref.reset()
            ref.profiles = [[0] * 16 for _ in range(8)]
            pending = []
        elif parts[0] == "G":
            channel, index = int(parts[1]), int(parts[2])
            value = {13: ref.debug_words(channel)[0], 24: ref.debug_words(channel)[1],
                     25: ref.dd_debug_word(channel)}.get(index, 0)
            events.append(("DBG", cycle, value))
        if parts[0] in ("Q", "E"):
            for record in sorted(pending, key=lambda r: r.channel):
                events.append(("ISSUE", cycle, record.channel))
                update, symbol, loss = ref.dump(record)
                if update:
                    events.append(("UPD", cycle + 100, Update(**update).pack()))
                if symbol:
                    events.append(("SYM", cycle + 100, symbol[0] | (symbol[1] << 64)))
                if loss:
                    events.append(("LOSS", cycle + 100, record.channel))
                if ref.fell_back():
                    events.append(("FALL", cycle + 100, record.channel))
                cycle += 8
            pending = []
            cycle += 200
            events.append(("READY" if parts[0] == "Q" else "END", cycle, None))
    return events


def parse(lines):
    events = []
    for line in lines:
        parts = line.split()
        if not parts:
            continue
        kind = parts[0]
        if kind in ("UPD", "SYM", "DBG"):
            events.append((kind, int(parts[1]), int(parts[2], 16)))
        elif kind in ("ISSUE", "FULL", "LOSS", "FALL"):
            events.append((kind, int(parts[1]), int(parts[2])))
        elif kind in ("READY", "END", "RESET"):
            events.append((kind, int(parts[1]), None))
        else:
            raise ValueError("unparsed bench line: " + line)
    return events


def make_dump(channel, sample, acc, gen=1, pilot=1, data_done=1, data_full=1, first=0, ppos=0, dpos=0,
              plen=1, dlen=1, wipe=0, long=0, pol=0, carr=0, code=0, poff=0, doff=0, warm=0,
              warm_ladder=0, cfg=0, sec=0, sat=0, profile=PROFILE):
    cfg |= profile << defs.CFG_PROFILE_LSB
    return DumpRecord(acc=[(int(i), int(q)) for i, q in acc], sample=sample, gen=gen, pilot_done=pilot,
                      data_done=data_done, data_full=data_full, first=first, blank_count=0, sat=sat,
                      pilot_pos=ppos, data_pos=dpos, pilot_len=plen, data_len=dlen, wipe=wipe, long=long,
                      polarity=pol, profile=profile, carr_rate=carr, code_rate=code, pilot_off=poff,
                      data_off=doff, warm_ladder=warm_ladder, warm=warm, channel=channel, cfg=cfg, sec=sec)


def clip32(value):
    return int(max(-(1 << 31), min((1 << 31) - 1, round(value))))


def prompt_acc(rng, amplitude, phase, noise, data_sign=1, tau=0.0, offsets=(-1.0, -0.5, 0.0, 0.5, 1.0)):
    """Seven accumulators for a prompt of the given amplitude and phase (cycles)."""
    acc = []
    for offset in offsets:
        gain = max(0.0, 1.0 - abs(tau - offset))
        value = amplitude * gain * np.exp(2j * np.pi * phase)
        acc.append((clip32(value.real + rng.normal(0, noise)), clip32(value.imag + rng.normal(0, noise))))
    data = data_sign * amplitude * max(0.0, 1.0 - abs(tau)) * np.exp(2j * np.pi * phase)
    acc.append((clip32(data.real + rng.normal(0, noise)), clip32(data.imag + rng.normal(0, noise))))
    pilot = amplitude * max(0.0, 1.0 - abs(tau)) * np.exp(2j * np.pi * phase)
    acc.append((clip32(pilot.real + rng.normal(0, noise)), clip32(pilot.imag + rng.normal(0, noise))))
    return acc


def compare_run(events, expected_updates, expected_symbols, expected_losses, label, expected_fallbacks=None):
    """Bit-exact comparison of updates, symbols, loss and fallback events, in order per channel."""
    got_updates = [Update.unpack(value) for kind, _, value in events if kind == "UPD"]
    got_symbols = [value for kind, _, value in events if kind == "SYM"]
    got_losses = [value for kind, _, value in events if kind == "LOSS"]
    check(len(got_updates) == len(expected_updates),
          "%s: %d updates, expected %d" % (label, len(got_updates), len(expected_updates)))
    by_channel = {}
    for update in got_updates:
        by_channel.setdefault(update.channel, []).append(update)
    want_by_channel = {}
    for update in expected_updates:
        want_by_channel.setdefault(update["channel"], []).append(update)
    mismatches = 0
    for channel, wants in want_by_channel.items():
        gots = by_channel.get(channel, [])
        for index, want in enumerate(wants):
            if index >= len(gots):
                break
            got = gots[index].__dict__
            if any(got[key] != want[key] for key in want):
                mismatches += 1
                if mismatches <= 5:
                    print("  %s ch %d update %d\n    got  %s\n    want %s" % (label, channel, index, got, want))
    check(mismatches == 0, "%s: %d updates differ from the reference" % (label, mismatches))
    want_symbols = [(w0 | (w1 << 64)) for w0, w1 in expected_symbols]
    check(sorted(got_symbols) == sorted(want_symbols),
          "%s: symbols differ (%d got, %d expected)" % (label, len(got_symbols), len(want_symbols)))
    check(sorted(got_losses) == sorted(expected_losses),
          "%s: loss events %s, expected %s" % (label, got_losses, expected_losses))
    if expected_fallbacks is not None:
        got_fallbacks = [value for kind, _, value in events if kind == "FALL"]
        check(sorted(got_fallbacks) == sorted(expected_fallbacks),
              "%s: %d fallback events, expected %d (channels %s, expected %s)"
              % (label, len(got_fallbacks), len(expected_fallbacks), sorted(got_fallbacks)[:20],
                 sorted(expected_fallbacks)[:20]))
    return got_updates


# ---------------------------------------------------------------------------
# (d) Scheduler: 64 dumps on one sample

def test_sched(seed):
    rng = np.random.default_rng(seed)
    bench = Bench("sched", seed)
    ref = LoopRef()
    profile = default_profile()
    bench.profile(PROFILE, profile)
    for index, value in enumerate(profile):
        ref.write_profile(PROFILE, index, value)
    expected_updates, expected_symbols, expected_losses = [], [], []

    rounds = 3
    for round_index in range(rounds):
        for channel in range(64):
            acc = prompt_acc(rng, AMPLITUDE * rng.uniform(0.2, 1.0), rng.uniform(-0.5, 0.5),
                             AMPLITUDE / 4, tau=rng.uniform(-0.4, 0.4))
            # Divider corners: both taps empty, or one of them
            if channel in (40, 41):
                acc[1] = (0, 0)
            if channel in (40, 42):
                acc[3] = (0, 0)
            warm = int(round_index == 0 and channel % 3 == 0)
            record = make_dump(channel, sample=1000 + round_index * SAMPLES_PER_MS, acc=acc, gen=3,
                               first=int(round_index == 0), carr=int(rng.integers(-(1 << 40), 1 << 40)),
                               code=int(rng.integers(0, 1 << 31)), warm=warm,
                               warm_ladder=int(rng.integers(0, 4)) if warm else 0,
                               ppos=round_index, dpos=round_index, sec=(4 << 8) | (4 << 24),
                               pilot=int(channel % 16 != 5 or round_index != 1))
            bench.dump(record)
            update, symbol, loss = ref.dump(record)
            if update:
                expected_updates.append(update)
            if symbol:
                expected_symbols.append(symbol)
            if loss:
                expected_losses.append(channel)
        bench.quiesce()
    want_debug = []
    for channel in (0, 17, 63):
        bench.debug(channel, 13)
        bench.debug(channel, 24)
        want_debug += ref.debug_words(channel)

    # Reset with a round of dumps in flight, then profiles and dumps in the first cycle after it
    partial = {}
    for channel in range(64):
        acc = prompt_acc(rng, AMPLITUDE, rng.uniform(-0.5, 0.5), AMPLITUDE / 4)
        record = make_dump(channel, sample=1000 + rounds * SAMPLES_PER_MS, acc=acc, gen=3, ppos=rounds,
                           dpos=rounds, carr=1 << 30, code=1 << 29, sec=(4 << 8) | (4 << 24))
        bench.dump(record)
        partial[channel] = ref.dump(record)[0]
    bench.wait(150)
    bench.reset()
    ref.reset()
    ref.profiles = [[0] * 16 for _ in range(8)]
    bench.profile(PROFILE, profile)
    for index, value in enumerate(profile):
        ref.write_profile(PROFILE, index, value)
    after_reset = []
    for channel in range(64):
        acc = prompt_acc(rng, AMPLITUDE, rng.uniform(-0.5, 0.5), AMPLITUDE / 4)
        record = make_dump(channel, sample=5000 + rounds * SAMPLES_PER_MS, acc=acc, gen=3, ppos=1, dpos=1,
                           carr=int(rng.integers(-(1 << 40), 1 << 40)), code=1 << 29, sec=(4 << 8) | (4 << 24))
        bench.dump(record)
        after_reset.append(ref.dump(record)[0])
    bench.quiesce()
    events = bench.run()
    reset_at = [index for index, (kind, _, _) in enumerate(events) if kind == "RESET"]
    check(len(reset_at) == 1, "sched: reset marker missing")
    cut = reset_at[0] if reset_at else len(events)
    before, after = events[:cut], events[cut:]
    ready_at = [index for index, (kind, _, _) in enumerate(before) if kind == "READY"]
    check(len(ready_at) == rounds, "sched: %d of %d rounds went idle before the reset" % (len(ready_at), rounds))
    if len(ready_at) != rounds:
        return
    compare_run(before[:ready_at[-1] + 1] + [("END", 0, None)] if ready_at else before,
                expected_updates, expected_symbols, expected_losses, "sched")
    in_flight = [Update.unpack(value) for kind, _, value in before[ready_at[-1] + 1:] if kind == "UPD"]
    check(all(update.__dict__ == partial[update.channel] for update in in_flight),
          "sched: an update issued before the reset differs from the reference")
    print("sched: %d updates left before the reset" % len(in_flight))
    compare_run(after, after_reset, [], [], "sched after reset")
    check(all((update["status"] & 3) == PULL_IN for update in after_reset),
          "sched: reference did not start from pull-in after the reset")

    # Issue order and latency per round
    issue_bound = 8 * 64 + 16
    # Whole rounds only: the three before the reset and the one after it
    whole = before[:ready_at[-1] + 1] + after
    full_cycles = [cycle for kind, cycle, _ in whole if kind == "FULL"]
    round_starts = sorted(set(full_cycles))
    issues = [(cycle, channel) for kind, cycle, channel in whole if kind == "ISSUE"]
    updates = [(cycle, value & 63) for kind, cycle, value in whole if kind == "UPD"]
    worst_issue = 0
    worst_latency = 0
    for round_index, start in enumerate(round_starts):
        end = round_starts[round_index + 1] if round_index + 1 < len(round_starts) else 1 << 62
        round_issues = [(cycle, channel) for cycle, channel in issues if start <= cycle < end]
        channels = sorted(channel for _, channel in round_issues)
        check(channels == list(range(64)), "sched round %d: issued channels are not each channel once" % round_index)
        if round_issues:
            worst_issue = max(worst_issue, max(cycle for cycle, _ in round_issues) - start)
        for cycle, channel in round_issues:
            later = [u for u, ch in updates if ch == channel and cycle < u <= cycle + 200]
            if later:
                worst_latency = max(worst_latency, later[0] - cycle)
    print("sched: last issue %d cycles after the dumps (bound %d), worst issue-to-update %d cycles (bound 110)"
          % (worst_issue, issue_bound, worst_latency))
    check(worst_issue <= issue_bound, "sched: last issue %d cycles after the dumps" % worst_issue)
    check(0 < worst_latency < 110, "sched: issue-to-update latency %d" % worst_latency)

    debug = [value for kind, _, value in before if kind == "DBG"]
    check(debug == want_debug, "sched: debug window words %s, expected %s" % (debug, want_debug))


# ---------------------------------------------------------------------------
# Engine emulation for the sync and issue cases

class Channel:
    """One channel as the engine would dump it: stage fields applied two dumps after their update."""

    def __init__(self, channel, rng, lp, ld, true_poff, rho=1.0, bit_sync=0, true_dphase=0, bit_len=20,
                 entry=0, data_entry=1, cn0_noise=8.0):
        self.channel = channel
        self.rng = rng
        self.lp, self.ld = lp, ld
        self.true_poff = true_poff
        self.rho = rho
        self.bit_sync = bit_sync
        self.true_dphase = true_dphase
        self.bit_len = bit_len
        self.entry = entry
        self.data_entry = data_entry
        self.noise = AMPLITUDE / cn0_noise
        self.epoch = 0
        self.stage = dict(pilot_off=0, data_off=0, polarity=0, wipe=0, long=0)
        self.pending = []
        self.first = 1
        self.sample = 0
        self.bits = rng.integers(0, 2, 10000)
        self.code = None
        self.signal_on = True
        self.plen = 4

    def sec_word(self):
        return self.entry | ((self.lp & 0xFF) << 8) | (self.data_entry << 16) | ((self.ld & 0xFF) << 24)

    def next_dump(self, code_bits):
        stage = self.stage
        pos = (self.epoch + stage["pilot_off"]) % self.lp
        if stage["long"]:
            epochs = min(self.plen, self.lp - pos)
        else:
            epochs = 1
        last = self.epoch + epochs - 1
        true_chip = (code_bits >> ((last + self.true_poff) % self.lp)) & 1
        sign = 1 - 2 * true_chip
        if stage["wipe"]:
            wiped = (code_bits >> ((last + stage["pilot_off"]) % self.lp)) & 1
            sign *= 1 - 2 * (wiped ^ stage["polarity"])
        amplitude = AMPLITUDE * epochs if self.signal_on else 0.0
        bit_index = (last + self.true_dphase) // self.bit_len
        data_sign = 1 - 2 * int(self.bits[bit_index]) if self.bit_sync else sign
        acc = prompt_acc(self.rng, amplitude * self.rho * sign, 0.01, self.noise * math.sqrt(epochs),
                         data_sign=data_sign / sign if sign else 1)
        cfg = (defs.CFG_BIT_SYNC and (self.bit_sync << defs.CFG_BIT_SYNC)) | (1 << defs.CFG_DATA_EN)
        cfg |= (self.plen << defs.CFG_PILOT_LEN_LSB) | (self.plen << defs.CFG_DATA_LEN_LSB)
        record = make_dump(self.channel, sample=self.sample, acc=acc, gen=2, first=self.first,
                           ppos=(last + stage["pilot_off"]) % self.lp,
                           dpos=(last + stage["data_off"]) % self.ld,
                           plen=self.plen, dlen=self.plen, wipe=stage["wipe"], long=stage["long"],
                           pol=stage["polarity"], carr=1 << 36, code=0x0BA0_0000,
                           poff=stage["pilot_off"], doff=stage["data_off"], cfg=cfg, sec=self.sec_word())
        self.first = 0
        self.epoch += epochs
        self.sample += epochs * SAMPLES_PER_MS
        # The update of the previous dump applies at this dump sample
        if len(self.pending) >= 1:
            update = self.pending.pop(0)
            if update and update["stage_valid"]:
                self.stage = dict(pilot_off=update["pilot_off"], data_off=update["data_off"],
                                  polarity=update["polarity"], wipe=update["wipe"], long=update["long"])
        return record

    def took(self, update):
        self.pending.append(update)


def random_code(rng, length):
    bits = rng.integers(0, 2, length)
    return int(sum(int(b) << i for i, b in enumerate(bits)))


def run_channels(test, seed, channels, codes, rounds, ref, bench, events_hook=None):
    """Lockstep-free run: the reference gives each update, the emulated engine applies it."""
    expected_updates, expected_symbols, expected_losses = [], [], []
    history = {ch.channel: [] for ch in channels}
    for round_index in range(rounds):
        for ch in channels:
            if events_hook:
                events_hook(round_index, ch)
            record = ch.next_dump(codes[ch.entry])
            bench.dump(record)
            update, symbol, loss = ref.dump(record)
            if update:
                expected_updates.append(update)
            if symbol:
                expected_symbols.append(symbol)
            if loss:
                expected_losses.append(ch.channel)
            ch.took(update)
            history[ch.channel].append((record, update, loss))
        # Leave every sync job time to finish, as the real dump spacing does
        bench.wait(300 * len(channels) + 200)
    return expected_updates, expected_symbols, expected_losses, history


def setup(bench, ref, profile, codes):
    bench.profile(PROFILE, profile)
    for index, value in enumerate(profile):
        ref.write_profile(PROFILE, index, value)
    for entry, code in codes.items():
        for half in range(2):
            value = (code >> (64 * half)) & ((1 << 64) - 1)
            bench.sec(2 * entry + half, value)
            ref.sec_words[2 * entry + half] = value


# ---------------------------------------------------------------------------
# (b) Secondary sync for 4, 20, 100 and 128 chips, bit sync, 128-chip wrap during bit sync

def test_sync(seed):
    rng = np.random.default_rng(seed)
    bench = Bench("sync", seed)
    ref = LoopRef()
    profile = default_profile(sync_thr=100, bit_thr=3)
    codes = {entry: random_code(rng, 128) for entry in range(4)}
    codes[5] = 0
    setup(bench, ref, profile, codes)
    channels = []
    for index, (length, offset, rho) in enumerate([(4, 3, 1.0), (20, 7, -1.0), (100, 55, 1.0), (128, 91, -1.0)]):
        channels.append(Channel(index, np.random.default_rng(seed * 10 + index), length, 1, offset, rho=rho,
                                entry=index, data_entry=5))
    # Bit sync with a 128-chip pilot code wrapping during the history, 20-epoch bits
    bit_channel = Channel(9, np.random.default_rng(seed * 10 + 9), 128, 20, 37, rho=1.0, bit_sync=1,
                          true_dphase=13, bit_len=20, entry=3, data_entry=5)
    bit_channel.epoch = 60
    channels.append(bit_channel)
    updates, symbols, losses, history = run_channels("sync", seed, channels, codes, 190, ref, bench)
    events = bench.run()
    compare_run(events, updates, symbols, losses, "sync")

    for ch in channels:
        synced = [(record, update) for record, update, _ in history[ch.channel]
                  if update and update["stage_valid"] and update["wipe"]]
        label = "sync ch %d (%d chips)" % (ch.channel, ch.lp)
        check(len(synced) > 0, label + ": never synced")
        if not synced:
            continue
        _, update = synced[0]
        want_pol = 1 if ch.rho < 0 else 0
        check(update["pilot_off"] == ch.true_poff % ch.lp,
              label + ": pilot offset %d, expected %d" % (update["pilot_off"], ch.true_poff))
        check(update["polarity"] == want_pol, label + ": polarity %d, expected %d" % (update["polarity"], want_pol))
        check(update["long"] == 1, label + ": long stage not requested with wipe-on")
        if ch.bit_sync:
            want_doff = ch.true_dphase % ch.ld
            check(update["data_off"] == want_doff,
                  label + ": bit sync data offset %d, expected %d" % (update["data_off"], want_doff))
        final = history[ch.channel][-1][1]
        check(final["status"] & 3 == LOCKED, label + ": ladder %d at the end, expected locked" % (final["status"] & 3))
    print("sync: %d channels checked" % len(channels))


# ---------------------------------------------------------------------------
# (c) Issue cases

def test_cases(seed):
    rng = np.random.default_rng(seed)
    bench = Bench("cases", seed)
    ref = LoopRef()
    profile = default_profile(sync_thr=100, bit_thr=3, lock_count=10, loss_count=8, lock_k=2)
    codes = {0: random_code(rng, 128), 5: 0}
    setup(bench, ref, profile, codes)

    # 180-degree lock before sync, then loss of lock
    lost = Channel(0, np.random.default_rng(seed + 100), 20, 1, 11, rho=-1.0, entry=0, data_entry=5)
    # Locked channel for symbols and data-only dumps
    data = Channel(1, np.random.default_rng(seed + 101), 20, 1, 4, rho=1.0, entry=0, data_entry=5)
    channels = [lost, data]
    loss_round = 185

    def hook(round_index, ch):
        if ch is lost and round_index == loss_round:
            ch.signal_on = False

    updates, symbols, losses, history = run_channels("cases", seed, channels, codes, 240, ref, bench, hook)

    # Data-only dumps and partial data dumps on the locked channel
    extra = []
    for kind in ("data_only_full", "data_only_partial", "pilot_partial"):
        acc = prompt_acc(rng, AMPLITUDE, 0.01, AMPLITUDE / 8)
        stage = data.stage
        record = make_dump(1, sample=data.sample + 1000, acc=acc, gen=2, pilot=int(kind == "pilot_partial"),
                           data_done=1, data_full=int(kind == "data_only_full"), ppos=0, dpos=0, plen=4, dlen=4,
                           wipe=stage["wipe"], long=stage["long"], pol=stage["polarity"], carr=1 << 36,
                           code=0x0BA0_0000, poff=stage["pilot_off"], doff=stage["data_off"],
                           cfg=(1 << defs.CFG_DATA_EN) | (4 << defs.CFG_PILOT_LEN_LSB), sec=data.sec_word())
        data.sample += 2000
        bench.dump(record)
        update, symbol, loss = ref.dump(record)
        extra.append((kind, update, symbol))
        if update:
            updates.append(update)
        if symbol:
            symbols.append(symbol)
        bench.wait(400)
    events = bench.run()
    compare_run(events, updates, symbols, losses, "cases")

    # 180-degree lock gives polarity 1 and no phase step at wipe-on
    rows = history[0]
    sync_rows = [i for i, (_, u, _) in enumerate(rows) if u and u["stage_valid"] and u["wipe"]]
    check(bool(sync_rows), "cases: the 180-degree channel never synced")
    if sync_rows:
        first = sync_rows[0]
        check(rows[first][1]["polarity"] == 1, "cases: 180-degree lock gave polarity %d" % rows[first][1]["polarity"])
        wiped = [i for i, (r, _, _) in enumerate(rows) if r.wipe]
        check(bool(wiped), "cases: wipe never reached the 180-degree channel")
        if wiped:
            step = abs(rows[wiped[0]][1]["carr_rate"] - rows[wiped[0] - 1][1]["carr_rate"])
            hz = step * SAMPLES_PER_MS * 1000 / 2 ** 48
            print("cases: carrier-rate step at wipe-on %.3f Hz" % hz)
            check(hz < 1.0, "cases: carrier-rate step of %.3f Hz at wipe-on" % hz)

    # Loss of lock returns to pull-in with the short stage and wipe off requested
    loss_rows = [i for i, (_, _, loss) in enumerate(rows) if loss]
    check(len(loss_rows) == 1, "cases: %d loss-of-lock events, expected 1" % len(loss_rows))
    if loss_rows:
        update = rows[loss_rows[0]][1]
        check(update["status"] & 3 == PULL_IN, "cases: ladder after loss %d" % (update["status"] & 3))
        check(update["stage_valid"] == 1 and update["wipe"] == 0 and update["long"] == 0,
              "cases: loss of lock did not request the short stage with wipe off")
        later = [r for r, _, _ in rows[loss_rows[0] + 2:]]
        check(all(r.wipe == 0 and r.long == 0 for r in later), "cases: engine still wiped after loss of lock")

    # Symbols only on DATA_DONE with DATA_FULL while locked, none from a data-only dump update
    got_updates = [value for kind, _, value in events if kind == "UPD"]
    pilot_dumps = sum(1 for ch in channels for r, _, _ in history[ch.channel]) + 1
    check(len(got_updates) == pilot_dumps, "cases: %d updates for %d pilot dumps" % (len(got_updates), pilot_dumps))
    kinds = {kind: (update, symbol) for kind, update, symbol in extra}
    check(kinds["data_only_full"][0] is None and kinds["data_only_full"][1] is not None,
          "cases: data-only full dump must give a symbol and no update")
    check(kinds["data_only_partial"][0] is None and kinds["data_only_partial"][1] is None,
          "cases: data-only dump without DATA_FULL must give nothing")
    check(kinds["pilot_partial"][1] is None, "cases: pilot dump without DATA_FULL gave a symbol")
    locked_symbols = sum(1 for r, u, _ in history[1] if u and (u["status"] & 3) == LOCKED and r.data_done)
    check(locked_symbols > 0, "cases: no symbols from the locked channel")
    early = [r for r, u, _ in history[1] if u and (u["status"] & 3) != LOCKED]
    early_samples = {r.sample for r in early}
    got_symbols = [value for kind, _, value in events if kind == "SYM"]
    check(not any((value & ((1 << 48) - 1)) in early_samples and ((value >> 48) & 63) == 1 for value in got_symbols),
          "cases: symbol sent before the channel was locked")
    print("cases: %d symbols, %d updates" % (len(got_symbols), len(got_updates)))


# ---------------------------------------------------------------------------
# (a) PLL jitter in lockstep

class JitterChannel:
    def __init__(self, channel, seed, config):
        self.channel = channel
        self.rng = np.random.default_rng(seed)
        self.n = SAMPLES_PER_MS
        cn0 = 10 ** (config["cn0_dbhz"] / 10)
        snr = cn0 * config["integration_s"]
        self.noise = AMPLITUDE / math.sqrt(2 * snr)
        # Start on frequency: the third-order loop rings for seconds after a frequency step,
        # and that transient would swamp the noise we want to measure.
        self.freq = round((2.0 + self.rng.uniform(-1, 1)) / 56.25e6 * 2 ** 48) / 2 ** 48
        self.phase_err = 0.0
        self.code_err = 0.0
        self.rate_old = self.freq
        self.rate_new = self.freq
        self.code_rate = 10.23e6 / 56.25e6
        self.code_true = self.code_rate
        self.sample = 0
        self.first = 1
        self.mean_errors = []
        self.disc = []

    def segment_sum(self, start_phase, slope, length):
        if length <= 0:
            return 0j, start_phase + slope * length, 0.0
        b = 2 * np.pi * slope
        if abs(b) < 1e-15:
            total = length * np.exp(2j * np.pi * start_phase)
        else:
            total = np.exp(2j * np.pi * start_phase) * (1 - np.exp(1j * b * length)) / (1 - np.exp(1j * b))
        mean = start_phase + slope * (length - 1) / 2.0
        return total, start_phase + slope * length, mean * length

    def next_dump(self):
        delay = defs.UPDATE_DELAY
        first_sum, phase, mean_a = self.segment_sum(self.phase_err, self.freq - self.rate_old, delay)
        second_sum, phase, mean_b = self.segment_sum(phase, self.freq - self.rate_new, self.n - delay)
        mean_error = (mean_a + mean_b) / self.n
        self.phase_err = phase
        prompt = AMPLITUDE * (first_sum + second_sum) / self.n
        tau = self.code_err
        self.code_err += (self.code_true - self.code_rate) * self.n
        acc = []
        for offset in (-1.0, -0.5, 0.0, 0.5, 1.0):
            gain = max(0.0, 1.0 - abs(tau - offset))
            value = prompt * gain
            acc.append((clip32(value.real + self.rng.normal(0, self.noise)),
                        clip32(value.imag + self.rng.normal(0, self.noise))))
        value = prompt * max(0.0, 1.0 - abs(tau))
        pilot = (clip32(value.real + self.rng.normal(0, self.noise)), clip32(value.imag + self.rng.normal(0, self.noise)))
        acc.append(pilot)
        acc.append(pilot)
        self.rate_old = self.rate_new
        self.sample += self.n
        carr = int(round(self.rate_old * 2 ** 48))
        record = make_dump(self.channel, sample=self.sample, acc=acc, gen=1, first=self.first, warm=self.first,
                           warm_ladder=SYNC, carr=carr, code=int(round(self.code_rate * 2 ** 30)),
                           sec=(1 << 8) | (1 << 24))
        self.first = 0
        ep = discriminator(pilot[0], pilot[1])
        self.mean_errors.append(mean_error)
        self.disc.append(ep)
        return record

    def took(self, update):
        self.rate_new = update.carr_rate / 2 ** 48
        self.code_rate = update.code_rate / 2 ** 30


def discriminator_gain(config, seed=1, trials=20000):
    """Open-loop slope and spread of the two-quadrant discriminator at the test C/N0."""
    rng = np.random.default_rng(seed)
    cn0 = 10 ** (config["cn0_dbhz"] / 10)
    noise = AMPLITUDE / math.sqrt(2 * cn0 * config["integration_s"])
    delta = 0.02
    means = []
    for phase in (-delta, delta):
        values = []
        for _ in range(trials):
            value = AMPLITUDE * np.exp(2j * np.pi * phase)
            i = clip32(value.real + rng.normal(0, noise))
            q = clip32(value.imag + rng.normal(0, noise))
            values.append(discriminator(i, q))
        means.append(np.mean(values))
    return (means[1] - means[0]) / (2 * delta)


def noise_bandwidth(profile, gain_d, n=SAMPLES_PER_MS, delay=defs.UPDATE_DELAY, length=6000):
    """2*Beq*T of the loop as built: the summed squared response of the mean phase error
    to a unit phase-equivalent discriminator impulse, with the apply delay inside the integration."""
    def coefficient(value):
        k = (value & 0xFFFF) - ((value & 0x8000) << 1)
        shift = (value >> 16) & 31
        return k * 2 ** shift * 2 ** 16 / 2 ** 64
    k1, k2, k3 = (coefficient(profile[i]) for i in range(3))
    f1 = f2 = 0.0
    phase = 0.0
    rate_old = rate_new = 0.0
    total = 0.0
    sum_first = delay * (delay - 1) / 2.0
    sum_second = (n - delay) * (n - delay - 1) / 2.0
    for k in range(length):
        mean = phase + (rate_old * sum_first + rate_old * delay * (n - delay) + rate_new * sum_second) / n
        phase = phase + rate_old * delay + rate_new * (n - delay)
        error = -mean
        total += error ** 2
        e = gain_d * error + (1.0 if k == 0 else 0.0)
        f1 += k3 * e
        f2 += f1 + k2 * e
        rate_old = rate_new
        rate_new = f2 + k1 * e
    return total


def test_jitter(seed):
    config = json.load(open(os.path.join(ROOT, "dv", "tests", "cases", "loop_jitter.json")))
    seeds = config["seeds"]
    profile = default_profile(sync_thr=255)
    gain_d = discriminator_gain(config)
    bw_term = noise_bandwidth(profile, gain_d)
    print("jitter: discriminator gain %.4f, 2*Beq*T %.5f (Beq %.2f Hz)"
          % (gain_d, bw_term, bw_term / (2 * config["integration_s"])))

    folder = build_dir("jitter")
    cmd_path = os.path.join(folder, "cmd.fifo")
    out_path = os.path.join(folder, "out.fifo")
    for path in (cmd_path, out_path):
        if os.path.exists(path):
            os.remove(path)
        os.mkfifo(path)
    total = config["settle_updates"] + config["updates"]
    process = subprocess.Popen(sim_command("jitter", 1, cmd_path, out_path, 400 * total + 100000), cwd=ROOT,
                               stdout=open(os.path.join(folder, "sim.log"), "w"), stderr=subprocess.STDOUT)
    out = open(out_path, "r")
    cmd = open(cmd_path, "w")
    channels = [JitterChannel(index, s, config) for index, s in enumerate(seeds)]
    ref = LoopRef()
    for index, value in enumerate(profile):
        cmd.write("P %d %08x\n" % (PROFILE * 16 + index, value))
        ref.write_profile(PROFILE, index, value)
    mismatches = 0
    cn0_readings = []
    try:
        for step in range(total):
            for ch in channels:
                record = ch.next_dump()
                cmd.write("D %d %s\n" % (ch.channel, record.hex()))
                ch.want = ref.dump(record)[0]
            cmd.write("Q\n")
            cmd.flush()
            got = {}
            while True:
                line = out.readline()
                if not line:
                    raise RuntimeError("simulation ended early")
                parts = line.split()
                if parts[0] == "UPD":
                    update = Update.unpack(int(parts[2], 16))
                    got[update.channel] = update
                elif parts[0] == "READY":
                    break
            for ch in channels:
                update = got.get(ch.channel)
                if update is None:
                    raise RuntimeError("no update for channel %d" % ch.channel)
                if update.__dict__ != ch.want:
                    mismatches += 1
                    if mismatches <= 3:
                        print("  jitter ch %d step %d\n    got  %s\n    want %s" % (ch.channel, step, update.__dict__, ch.want))
                if step == total - 1:
                    cn0_readings.append((update.status >> 8) / 4.0)
                ch.took(update)
        cmd.write("E\n")
        cmd.flush()
        for line in out:
            pass
    except Exception as error:
        check(False, "jitter: lockstep run failed: %s" % error)
    finally:
        try:
            cmd.close()
        except OSError:
            pass
        process.wait(timeout=120)
    check(process.returncode == 0, "jitter: simulation exit code %s" % process.returncode)
    check(mismatches == 0, "jitter: %d updates differ from the reference" % mismatches)

    settle = config["settle_updates"]
    ratios = []
    measured_total = bound_total = 0.0
    print("seed  sigma_phi(cyc)  sigma_d(cyc)  bound(cyc)  ratio")
    for ch, s in zip(channels, seeds):
        errors = np.array(ch.mean_errors[settle:settle + config["updates"]])
        disc = np.array(ch.disc[settle:settle + config["updates"]])
        if len(errors) < config["updates"]:
            check(False, "jitter seed %d: only %d updates" % (s, len(errors)))
            continue
        sigma_phi = float(np.std(errors))
        sigma_d = float(np.std(disc - gain_d * errors))
        bound = sigma_d / gain_d * math.sqrt(bw_term)
        ratios.append(sigma_phi / bound)
        measured_total += sigma_phi ** 2
        bound_total += bound ** 2
        print("%4d  %.6f        %.6f      %.6f    %.3f" % (s, sigma_phi, sigma_d, bound, sigma_phi / bound))
    if ratios:
        aggregate = math.sqrt(measured_total / bound_total)
        print("jitter: aggregate ratio %.3f over %d seeds (limit 1 +- %.2f)" % (aggregate, len(ratios), config["tolerance"]))
        check(abs(aggregate - 1.0) <= config["tolerance"], "jitter: aggregate ratio %.3f" % aggregate)
    if cn0_readings:
        print("jitter: C/N0 readings %s dB-Hz" % cn0_readings)
        check(all(abs(r - config["cn0_dbhz"]) <= 1.5 for r in cn0_readings),
              "jitter: C/N0 reading off by more than 1.5 dB")


# ---------------------------------------------------------------------------
# Double-delta profiles and arithmetic

def dd_profile(early=1, late=3, outer_early=0, outer_late=4, dd_en=1, dd_count=0, cl_thr=255, dll=(76, 0, 0, 0),
               dd=(76, 0, 0, 0), lock_count=10, loss_count=20):
    """A profile with the double-delta fields set. dll and dd are (K1, S1, K2, S2)."""
    words = default_profile(lock_count=lock_count, loss_count=loss_count)
    words[5], words[6] = word(dll[0], dll[1]), word(dll[2], dll[3])
    words[8] = early | (late << 4) | (8 << 8) | (outer_early << 12) | (outer_late << 16) | (dd_en << 24)
    words[11] |= (dd_count << 16) | (cl_thr << 24)
    words[14], words[15] = word(dd[0], dd[1]), word(dd[2], dd[3])
    return words


def dd_terms(acc, words):
    """Our own double-delta quantities for a dump under a profile: (numDD, denDD, |d-c| << 8,
    CL_THR * (d + c), CL_THR)."""
    def tap(shift):
        return min((words[8] >> shift) & 7, 4)

    def quarter(index):
        return model_loop.cordic(acc[index][0] >> 2, acc[index][1] >> 2)[1] >> 2

    a, b, c, d = (quarter(tap(shift)) for shift in (0, 4, 12, 16))
    threshold = (words[11] >> 24) & 0xFF
    return 2 * (b - a) - (d - c), 2 * (b + a) + (d + c), abs(d - c) << 8, threshold * (d + c), threshold


def dd_in_use(update):
    """Status says locked with bit 7 clear: the double-delta discriminator was used."""
    return (update["status"] & 3) == LOCKED and not (update["status"] >> 7) & 1


def magnitude_vector(rng, target):
    """(I, Q) whose CORDIC magnitude, after the loop's two shifts, is exactly target."""
    guess = int(round(target * 4 / 1.6467602581))
    for x in sorted(range(max(guess - 8, 1), guess + 9), key=lambda v: abs(v - guess)):
        if model_loop.cordic(x, 0)[1] >> 2 == target:
            sign = 1 if rng.random() < 0.5 else -1
            return sign * 4 * x + int(rng.integers(0, 4)), int(rng.integers(0, 4))
    return None


def gain_pair(rng, low, high):
    """Random signed K and shift S with |K| * 2^S between 2^low and 2^high."""
    total = rng.uniform(low, high)
    shift = int(max(0, math.ceil(total - 15)))
    k = int(round(2 ** (total - shift))) * (1 if rng.random() < 0.7 else -1)
    return max(-32768, min(32767, k)), shift


def random_dd_profile(rng, index):
    early, late = (int(v) for v in rng.integers(0, 8, 2))
    if index % 4 == 0:
        outer_early, outer_late = early, late
    elif index % 4 == 1:
        outer_early, outer_late = 2, int(rng.integers(0, 8))
    elif index % 4 == 2:
        outer_early, outer_late = int(rng.integers(0, 8)), 2
    else:
        outer_early, outer_late = (int(v) for v in rng.integers(0, 8, 2))
    cl_thr = [0, 255, 1][index] if index < 3 else int(rng.integers(2, 255))
    dd_count = [0, 1, 3, 12, 40][index % 5]
    dll = gain_pair(rng, 16, 26) + gain_pair(rng, 10, 20)
    dd = gain_pair(rng, 16, 26) + gain_pair(rng, 10, 20)
    if index == 5:
        dd = dd[:2] + (0, 0)
    return dd_profile(early, late, outer_early, outer_late, dd_en=int(index != 7), dd_count=dd_count, cl_thr=cl_thr,
                      dll=dll, dd=dd, lock_count=3, loss_count=int(rng.integers(2, 9)))


def tap_accumulators(rng, words, kind):
    """Seven accumulators whose DD taps fall into one of the divider and code-lock corners."""
    amplitude = AMPLITUDE * 2 ** rng.uniform(-6, 8)
    acc = prompt_acc(rng, amplitude, rng.uniform(-0.5, 0.5), amplitude / 8, tau=rng.uniform(-0.25, 0.25),
                     offsets=(-0.5, -0.25, 0.0, 0.25, 0.5))
    acc[5] = acc[6] = (clip32(AMPLITUDE * rng.uniform(0.5, 2.0)), int(rng.normal(0, AMPLITUDE / 64)))
    taps = [min((words[8] >> shift) & 7, 4) for shift in (0, 4, 12, 16)]

    def tiny():
        return int(rng.integers(-4, 8)), int(rng.integers(-4, 8))

    if kind == "zero":
        for index in taps:
            acc[index] = tiny()
    elif kind == "equal":
        for index in ((taps[0], taps[3]) if rng.random() < 0.5 else (taps[1], taps[2])):
            acc[index] = tiny()
    elif kind == "top" and len(set(taps)) == 4:
        # Early inner empty, outer late small and outer early about 500 times larger, so the
        # code-lock test still passes and the quotient lands at the top of its range
        acc[taps[0]] = tiny()
        d = int(rng.integers(1, 4))
        vectors = [magnitude_vector(rng, int(rng.integers(400, 510)) * d), magnitude_vector(rng, d),
                   magnitude_vector(rng, int(rng.integers(1 << 20, 1 << 24)))]
        if None not in vectors:
            acc[taps[2]], acc[taps[3]], acc[taps[1]] = vectors
    elif kind == "edge":
        threshold = (words[11] >> 24) & 0xFF
        if threshold and taps[2] != taps[3]:
            g = math.gcd(256 - threshold, 256 + threshold)
            small, large = (256 - threshold) // g, (256 + threshold) // g
            k = int(rng.integers(1, max(2, (1 << 22) // large)))
            c, d = k * small, k * large
            d += int(rng.integers(-1, 2))
            if rng.random() < 0.5:
                c, d = d, c
            vectors = [magnitude_vector(rng, c), magnitude_vector(rng, d)]
            if None not in vectors:
                acc[taps[2]], acc[taps[3]] = vectors
    return acc


# ---------------------------------------------------------------------------
# Double-delta random dumps, bit-exact against the model

def test_dd_rand(seed):
    rng = np.random.default_rng(seed)
    bench = Bench("dd_rand", seed)
    ref = LoopRef()
    profiles = [random_dd_profile(rng, index) for index in range(8)]
    for index, words in enumerate(profiles):
        bench.profile(index, words)
        for w, value in enumerate(words):
            ref.write_profile(index, w, value)

    channels = [int(c) for c in rng.choice(64, 16, replace=False)]
    profile_of = {channel: index % 8 for index, channel in enumerate(channels)}
    sample = {channel: int(rng.integers(0, 1000)) for channel in channels}
    started = set()
    bad_until = {channel: -1 for channel in channels}
    expected_updates, expected_symbols, expected_losses, expected_fallbacks = [], [], [], []
    last_dd = {channel: False for channel in channels}
    corners = dict(den_zero=0, num_equals_den=0, quotient_top=0, edge_false=0, edge_true=0)
    causes = dict(code_lock=0, loss=0, disabled=0, other=0)
    dd_updates = 0
    rounds = 320

    for round_index in range(rounds):
        for channel in channels:
            if rng.random() > 0.75:
                continue
            if rng.random() < 0.01:
                bad_until[channel] = round_index + 10
            if rng.random() < 0.01 and channel in started:
                profile_of[channel] = int(rng.integers(0, 8))
            profile = profile_of[channel]
            words = ref.profiles[profile]
            first = int(channel not in started or rng.random() < 0.01)
            started.add(channel)
            kind = rng.choice(["track", "zero", "equal", "top", "edge"], p=[0.45, 0.08, 0.12, 0.15, 0.2])
            acc = tap_accumulators(rng, words, kind)
            if round_index < bad_until[channel]:
                acc[6] = (int(rng.integers(-AMPLITUDE, AMPLITUDE)), int(rng.integers(-AMPLITUDE, AMPLITUDE)))
            sample[channel] += SAMPLES_PER_MS
            record = make_dump(channel, sample=sample[channel], acc=acc, gen=int(rng.integers(0, 4)), first=first,
                               warm=first, warm_ladder=LOCKED if rng.random() < 0.85 else int(rng.integers(0, 4)),
                               carr=int(rng.integers(-(1 << 36), 1 << 36)),
                               code=0x0BA0_0000 + int(rng.integers(-9999, 9999)), sec=(1 << 8) | (1 << 24),
                               profile=profile)
            bench.dump(record)
            update, symbol, loss = ref.dump(record)
            expected_updates.append(update)
            if symbol:
                expected_symbols.append(symbol)
            if loss:
                expected_losses.append(channel)
            fell = ref.fell_back()
            if fell:
                expected_fallbacks.append(channel)

            # Corners met while double-delta was in use. A zero denominator or |numDD| = denDD
            # needs an empty outer tap, which fails the code-lock test, so their quotient never
            # reaches an update and we can only check the fallback they cause.
            num, den, lhs, rhs, threshold = dd_terms(acc, words)
            now_dd = dd_in_use(update)
            dd_updates += now_dd
            steady = (last_dd[channel] and not first and (update["status"] & 3) == LOCKED
                      and (words[8] >> 24) & 1)
            if steady and den == 0:
                corners["den_zero"] += 1
            if steady and den and abs(num) == den:
                corners["num_equals_den"] += 1
            if now_dd and den and abs(num) * (1 << 15) // den >= 32766:
                corners["quotient_top"] += 1
            if steady and rhs and lhs == rhs:
                corners["edge_false"] += 1
            if steady and rhs and 0 < rhs - lhs <= 256 + threshold:
                corners["edge_true"] += 1
            if fell:
                if (update["status"] & 3) != LOCKED:
                    causes["loss"] += 1
                elif not (words[8] >> 24) & 1:
                    causes["disabled"] += 1
                elif rhs <= lhs:
                    causes["code_lock"] += 1
                else:
                    causes["other"] += 1
            last_dd[channel] = now_dd
        bench.quiesce()

        # Profile rewritten between two issues of its channels
        if rng.random() < 0.08:
            profile = int(rng.integers(0, 7))
            words = list(ref.profiles[profile])
            if rng.random() < 0.6:
                words[8] ^= 1 << 24
            else:
                words[11] = (words[11] & 0xFFFF) | (int(rng.integers(0, 30)) << 16) | (int(rng.integers(0, 256)) << 24)
            bench.profile(profile, words)
            for w, value in enumerate(words):
                ref.write_profile(profile, w, value)

    want_debug = []
    for channel in channels:
        for index in (13, 24, 25):
            bench.debug(channel, index)
        want_debug += ref.debug_words(channel) + [ref.dd_debug_word(channel)]
    events = bench.run()
    compare_run(events, expected_updates, expected_symbols, expected_losses, "dd_rand", expected_fallbacks)
    debug = [value for kind, _, value in events if kind == "DBG"]
    check(debug == want_debug, "dd_rand: debug words 13, 24 and 25 differ from the model")

    print("dd_rand: %d updates, %d on double-delta, %d fallbacks (%s), %d losses"
          % (len(expected_updates), dd_updates, len(expected_fallbacks),
             ", ".join("%s %d" % item for item in causes.items()), len(expected_losses)))
    print("dd_rand: corners on double-delta updates: %s" % ", ".join("%s %d" % item for item in corners.items()))
    for name, count in corners.items():
        check(count >= 3, "dd_rand: corner %s reached %d times, fewer than 3" % (name, count))
    for name in ("code_lock", "loss", "disabled"):
        check(causes[name] >= 1, "dd_rand: no fallback through %s" % name)
    check(dd_updates >= len(expected_updates) // 8, "dd_rand: only %d double-delta updates" % dd_updates)


# ---------------------------------------------------------------------------
# Double-delta and early-minus-late issues back to back

def test_dd_mixed(seed):
    rng = np.random.default_rng(seed)
    bench = Bench("dd_mixed", seed)
    ref = LoopRef()
    profiles = {
        0: dd_profile(dd=(24000, 8, 900, 2), dll=(9000, 6, 300, 1)),
        1: dd_profile(dd_en=0, dd=(24000, 8, 900, 2), dll=(9000, 6, 300, 1)),
        2: dd_profile(early=0, late=4, outer_early=1, outer_late=3, dd=(-20000, 9, 0, 0), dll=(7000, 7, 0, 0)),
        3: default_profile(),
    }
    for index, words in profiles.items():
        bench.profile(index, words)
        for w, value in enumerate(words):
            ref.write_profile(index, w, value)
    is_dd = {0: True, 1: False, 2: True, 3: False}
    choice = [int(p) for p in rng.integers(0, 4, 64)]

    rounds = 5
    expected_updates, expected_symbols, expected_fallbacks = [], [], []
    for round_index in range(rounds):
        for channel in range(64):
            acc = prompt_acc(rng, AMPLITUDE * rng.uniform(0.5, 1.0), rng.normal(0, 0.01), AMPLITUDE / 64,
                             tau=rng.uniform(-0.1, 0.1), offsets=(-0.5, -0.25, 0.0, 0.25, 0.5))
            record = make_dump(channel, sample=2000 + round_index * SAMPLES_PER_MS, acc=acc, gen=2,
                               first=int(round_index == 0), warm=int(round_index == 0), warm_ladder=LOCKED,
                               carr=1 << 36, code=0x0BA0_0000, sec=(1 << 8) | (1 << 24), profile=choice[channel])
            bench.dump(record)
            update, symbol, _ = ref.dump(record)
            expected_updates.append(update)
            if symbol:
                expected_symbols.append(symbol)
            if ref.fell_back():
                expected_fallbacks.append(channel)
        bench.quiesce()
    events = bench.run()
    compare_run(events, expected_updates, expected_symbols, [], "dd_mixed", expected_fallbacks)

    # Every channel on the discriminator its profile asks for
    wrong = [u["channel"] for u in expected_updates if dd_in_use(u) != is_dd[choice[u["channel"]]]]
    check(not wrong, "dd_mixed: the model used the other discriminator on channels %s" % sorted(set(wrong)))

    # Neighbours in issue order
    issues = [(cycle, channel) for kind, cycle, channel in events if kind == "ISSUE"]
    pairs = {(a, b): 0 for a in (True, False) for b in (True, False)}
    for (_, first), (_, second) in zip(issues, issues[1:]):
        pairs[(is_dd[choice[first]], is_dd[choice[second]])] += 1
    print("dd_mixed: issue neighbours DD-DD %d, DD-EML %d, EML-DD %d, EML-EML %d"
          % (pairs[(True, True)], pairs[(True, False)], pairs[(False, True)], pairs[(False, False)]))
    check(min(pairs.values()) >= 10, "dd_mixed: too few neighbours of some kind")

    # Issue-to-update latency and round bounds
    fills = sorted({cycle for kind, cycle, _ in events if kind == "FULL"})
    updates = [(cycle, value & 63) for kind, cycle, value in events if kind == "UPD"]
    latencies = []
    worst_issue = worst_update = 0
    for round_index, start in enumerate(fills):
        end = fills[round_index + 1] if round_index + 1 < len(fills) else 1 << 62
        round_issues = [(cycle, channel) for cycle, channel in issues if start <= cycle < end]
        check(sorted(c for _, c in round_issues) == list(range(64)),
              "dd_mixed round %d: issued channels are not each channel once" % round_index)
        gaps = {b[0] - a[0] for a, b in zip(round_issues, round_issues[1:])}
        check(gaps == {8}, "dd_mixed round %d: issues %s cycles apart, expected 8" % (round_index, sorted(gaps)))
        for cycle, channel in round_issues:
            later = [u for u, ch in updates if ch == channel and cycle < u]
            if later:
                latencies.append(later[0] - cycle)
                worst_update = max(worst_update, later[0] - start)
            worst_issue = max(worst_issue, cycle - start)
    check(len(latencies) == 64 * rounds, "dd_mixed: %d issues with an update, expected %d"
          % (len(latencies), 64 * rounds))
    if latencies:
        print("dd_mixed: issue-to-update %d to %d cycles over %d issues (specified 100, limit 110); last issue %d "
              "and last update %d cycles after the dumps (bounds 528 and 628)"
              % (min(latencies), max(latencies), len(latencies), worst_issue, worst_update))
        check(set(latencies) == {100}, "dd_mixed: issue-to-update latencies %s, specified 100"
              % sorted(set(latencies)))
        check(max(latencies) <= 110, "dd_mixed: issue-to-update latency %d over the limit" % max(latencies))
    check(worst_issue <= 8 * 64 + 16, "dd_mixed: last issue %d cycles after the dumps" % worst_issue)
    check(worst_update <= 8 * 64 + 16 + 100, "dd_mixed: last update %d cycles after the dumps" % worst_update)


# ---------------------------------------------------------------------------
# Lockstep runs on the code loop

class Lockstep:
    """The bench through named pipes, one round of dumps at a time. Every update is checked
    bit-exactly against the model before its rates go back into the emulated channel."""

    def __init__(self, test, ref, max_cycles):
        self.test = test
        self.ref = ref
        self.mismatches = 0
        self.fallbacks = []
        self.want_fallbacks = []
        self.process = None
        if MODEL_ONLY:
            self.dut = LoopRef()
            return
        folder = build_dir(test)
        self.log_path = os.path.join(folder, "sim.log")
        cmd_path = os.path.join(folder, "cmd.fifo")
        out_path = os.path.join(folder, "out.fifo")
        for path in (cmd_path, out_path):
            if os.path.exists(path):
                os.remove(path)
            os.mkfifo(path)
        self.process = subprocess.Popen(sim_command(test, 1, cmd_path, out_path, max_cycles), cwd=ROOT,
                                        stdout=open(self.log_path, "w"), stderr=subprocess.STDOUT)
        self.out = open(out_path, "r")
        self.cmd = open(cmd_path, "w")

    def profile(self, index, words):
        for w, value in enumerate(words):
            self.ref.write_profile(index, w, value)
            if MODEL_ONLY:
                self.dut.write_profile(index, w, value)
            else:
                self.cmd.write("P %d %08x\n" % (index * 16 + w, value))

    def round(self, records):
        wants = {}
        for record in records:
            wants[record.channel] = self.ref.dump(record)[0]
            if self.ref.fell_back():
                self.want_fallbacks.append(record.channel)
        got = {}
        if MODEL_ONLY:
            for record in records:
                got[record.channel] = Update(**self.dut.dump(record)[0])
                if self.dut.fell_back():
                    self.fallbacks.append(record.channel)
        else:
            for record in records:
                self.cmd.write("D %d %s\n" % (record.channel, record.hex()))
            self.cmd.write("Q\n")
            self.cmd.flush()
            while True:
                line = self.out.readline()
                if not line:
                    raise RuntimeError("simulation ended early")
                parts = line.split()
                if parts[0] == "UPD":
                    update = Update.unpack(int(parts[2], 16))
                    got[update.channel] = update
                elif parts[0] == "FALL":
                    self.fallbacks.append(int(parts[2]))
                elif parts[0] == "READY":
                    break
        for channel, want in wants.items():
            update = got.get(channel)
            if update is None:
                raise RuntimeError("no update for channel %d" % channel)
            if update.__dict__ != want:
                self.mismatches += 1
                if self.mismatches <= 3:
                    print("  %s ch %d\n    got  %s\n    want %s" % (self.test, channel, update.__dict__, want))
        return got

    def close(self, failed=False):
        if self.process is not None:
            try:
                self.cmd.write("E\n")
                self.cmd.close()
                for _ in self.out:
                    pass
            except OSError:
                pass
            if failed:
                self.process.kill()
            self.process.wait(timeout=120)
            check(self.process.returncode == 0, "%s: simulation exit code %s (log in %s)"
                  % (self.test, self.process.returncode, self.log_path))
        check(self.mismatches == 0, "%s: %d updates differ from the model" % (self.test, self.mismatches))
        check(sorted(self.fallbacks) == sorted(self.want_fallbacks), "%s: fallback events on channels %s, expected %s"
              % (self.test, sorted(self.fallbacks)[:20], sorted(self.want_fallbacks)[:20]))


def carrier_sum(start_phase, slope, length):
    """Sum of exp(2j*pi*phase) over length samples of a phase ramp, and the phase after it."""
    if length <= 0:
        return 0j, start_phase
    b = 2 * np.pi * slope
    if abs(b) < 1e-15:
        total = length * np.exp(2j * np.pi * start_phase)
    else:
        total = np.exp(2j * np.pi * start_phase) * (1 - np.exp(1j * b * length)) / (1 - np.exp(1j * b))
    return total, start_phase + slope * length


class CodeChannel:
    """A channel whose dumps come from the filtered correlation at the code error that the
    bench's own rates leave, with an optional reflection (amplitude, delay in chips, phase in
    cycles). Each rate applies UPDATE_DELAY samples into the integration after its dump."""

    def __init__(self, channel, profile, peak, offsets, reflection=None, cn0=None, seed=0, rate_offset=0.0):
        self.channel = channel
        self.cn0 = cn0
        self.rng = np.random.default_rng(seed)
        self.profile = profile
        self.peak = peak
        self.offsets = list(offsets)
        self.reflection = reflection
        self.freq = round(2.0 / 56.25e6 * 2 ** 48) / 2 ** 48
        self.carr = [self.freq, self.freq]
        self.phase = 0.0
        self.code_true = round(10.23e6 / 56.25e6 * 2 ** 30) / 2 ** 30
        self.code = [self.code_true, self.code_true]
        self.code_true += rate_offset / 2 ** 30
        self.tau = 0.0
        self.sample = 0
        self.first = 1
        self.errors = []
        self.ends = []
        self.updates = []

    def next_dump(self):
        n, delay = SAMPLES_PER_MS, defs.UPDATE_DELAY
        first_sum, phase = carrier_sum(self.phase, self.freq - self.carr[0], delay)
        second_sum, self.phase = carrier_sum(phase, self.freq - self.carr[1], n - delay)
        carrier = (first_sum + second_sum) / n

        drift_old = self.code_true - self.code[0]
        drift_new = self.code_true - self.code[1]
        mean = self.tau + (drift_old * (delay * (delay - 1) / 2 + delay * (n - delay))
                           + drift_new * (n - delay) * (n - delay - 1) / 2) / n
        self.tau += drift_old * delay + drift_new * (n - delay)
        self.errors.append(mean)
        self.ends.append(self.tau)

        values = multipath.two_path_dump(self.rng, mean, float(np.angle(carrier)) / (2 * np.pi), self.offsets[:5],
                                         self.peak, AMPLITUDE * abs(carrier), self.reflection, self.cn0)
        self.carr[0], self.code[0] = self.carr[1], self.code[1]
        self.sample += n
        record = make_dump(self.channel, sample=self.sample, acc=values, gen=1, first=self.first, warm=self.first,
                           warm_ladder=LOCKED, carr=int(round(self.carr[0] * 2 ** 48)),
                           code=int(round(self.code[0] * 2 ** 30)), sec=(1 << 8) | (1 << 24), profile=self.profile)
        self.first = 0
        return record

    def took(self, update):
        self.carr[1] = update.carr_rate / 2 ** 48
        self.code[1] = update.code_rate / 2 ** 30
        self.updates.append(update.__dict__)


def run_lockstep(test, channels, profiles, rounds, events=None):
    """Runs the channels for a number of rounds; events(round, channels) may change them first."""
    ref = LoopRef()
    bench = Lockstep(test, ref, 1200 * rounds * max(1, len(channels) // 8) + 100000)
    failed = False
    try:
        for index, words in profiles.items():
            bench.profile(index, words)
        for round_index in range(rounds):
            if events:
                events(round_index, channels)
            got = bench.round([ch.next_dump() for ch in channels])
            for ch in channels:
                ch.took(got[ch.channel])
    except Exception as error:
        failed = True
        check(False, "%s: lockstep run failed: %s" % (test, error))
    bench.close(failed)
    return not failed


def dll_gains(slope, bandwidth, damping=0.7071, period=0.001):
    """(K1, S1, K2, S2) of a second-order carrier-aided DLL with this noise bandwidth (Hz), from
    the discriminator slope in Q1.15 per chip."""
    wn = 8 * damping * bandwidth / (1 + 4 * damping ** 2)
    gains = ()
    for k in (2 * damping * wn * period, (wn * period) ** 2):
        value = k * 2 ** 46 / (slope * SAMPLES_PER_MS)
        shift = max(0, math.ceil(math.log2(value / 32767)))
        # An integral gain that rounds to 0 stays at 1, because only the integrator takes out
        # the rounding of the code-rate word
        gains += (max(1, int(round(value / 2 ** shift))), shift)
    return gains


def built_bandwidth(gains, slope, period=0.001, length=20000):
    """Noise bandwidth (Hz) that quantized gains give with a linear discriminator, from the
    loop's response to a unit code step, with each rate applied UPDATE_DELAY samples late."""
    n, delay = SAMPLES_PER_MS, defs.UPDATE_DELAY
    k1 = gains[0] * 2 ** gains[1] * slope / 2 ** 46
    k2 = gains[2] * 2 ** gains[3] * slope / 2 ** 46
    error, integral = 1.0, 0.0
    rate_old = rate_new = 0.0
    ends = [error]
    for _ in range(length):
        mean = error - (rate_old * (delay * (delay - 1) / 2 + delay * (n - delay))
                        + rate_new * (n - delay) * (n - delay - 1) / 2) / n
        error -= rate_old * delay + rate_new * (n - delay)
        ends.append(error)
        integral += k2 * mean
        rate_old, rate_new = rate_new, integral + k1 * mean
    response = -np.diff(ends[1:])
    return float(np.sum(response ** 2)) / (2 * period)


# ---------------------------------------------------------------------------
# Closed-loop DLL bandwidth with double-delta

def test_dd_bandwidth(seed):
    config = json.load(open(os.path.join(ROOT, "dv", "tests", "cases", "loop_dd_bandwidth.json")))
    peak = multipath.Peak(multipath.filter_taps())
    inner, outer = config["inner_chips"], config["outer_chips"]
    period = config["integration_s"]
    design = config["bandwidth_hz"]
    slope_dd = multipath.slope("dd", peak, inner, outer)
    slope_eml = multipath.slope("eml", peak, inner)
    gain_dd = dll_gains(slope_dd, design, config["damping"], period)
    gain_eml = dll_gains(slope_eml, design, config["damping"], period)
    profile = dd_profile(dd_count=0, cl_thr=255, dll=gain_eml, dd=gain_dd)
    steps = config["steps_chips"]
    secant = [float(multipath.curve("dd", peak, [s], inner, outer)[0]) * multipath.Q15 / (s * slope_dd) for s in steps]
    print("dd_bandwidth: taps at %.4f and %.4f chip, slope %.1f per chip with double-delta, %.1f with "
          "early-minus-late" % (inner, outer, slope_dd, slope_eml))
    print("dd_bandwidth: KDD1 %d, SDD1 %d, KDD2 %d, SDD2 %d for %.3f Hz; %.4f Hz as quantized" % (
        gain_dd + (design, built_bandwidth(gain_dd, slope_dd, period))))
    print("dd_bandwidth: secant over tangent slope at the steps %s" % " ".join("%.3f" % r for r in secant))
    print("dd_bandwidth: tolerance %.0f%% of the design value, because %s"
          % (100 * config["tolerance"], config["tolerance_reason"]))

    # Each stepped channel has a twin with the same noise and no step, so the difference of
    # their code errors is the step response alone. Without noise the code-rate word's LSB
    # would hold the error in a dead zone of about 0.02 chip at 1 Hz, so the noise is needed.
    offsets = [-outer, -inner, 0.0, inner, outer]
    runs = [(size, seed * 100 + repeat) for repeat in range(config["repeats"]) for size in steps]
    channels = []
    for index, (size, noise_seed) in enumerate(runs):
        for twin in range(2):
            channels.append(CodeChannel(2 * index + twin, 0, peak, offsets, cn0=config["cn0_dbhz"], seed=noise_seed,
                                        rate_offset=config["rate_offset_lsb"]))
    settle = config["settle_updates"]

    def step_at(round_index, chans):
        if round_index == settle:
            for index, (size, _) in enumerate(runs):
                chans[2 * index].tau += size

    if not run_lockstep("dd_bandwidth", channels, {0: profile}, settle + config["updates"], step_at):
        return
    check(all(dd_in_use(u) for ch in channels for u in ch.updates), "dd_bandwidth: a channel left double-delta")
    responses = {size: [] for size in steps}
    for index, (size, _) in enumerate(runs):
        stepped, twin = channels[2 * index], channels[2 * index + 1]
        difference = (np.array(stepped.ends[settle:]) - np.array(twin.ends[settle:])) / size
        responses[size].append(difference[:-1] - difference[1:])
    measured = []
    for size in steps:
        response = np.mean(responses[size], axis=0)
        measured.append(float(np.sum(response ** 2)) / (2 * period))
        print("dd_bandwidth: step %+.3f chip, %d pairs, Bn %.4f Hz" % (size, len(responses[size]), measured[-1]))
    mean = float(np.mean(measured))
    limit = config["tolerance"] * design
    print("FIGURE dd_dll_noise_bandwidth %.4f Hz measured against %.4f Hz designed (tolerance %.4f Hz)"
          % (mean, design, limit))
    check(abs(mean - design) <= limit, "dd_bandwidth: %.4f Hz measured against %.4f Hz designed" % (mean, design))


# ---------------------------------------------------------------------------
# Multipath envelope, closed loop

def test_dd_envelope(seed, sweep="ci"):
    config = json.load(open(os.path.join(ROOT, "dv", "tests", "cases", "loop_dd_envelope.json")))
    peak = multipath.Peak(multipath.filter_taps())
    inner, outer = config["inner_chips"], config["outer_chips"]
    period = config["integration_s"]
    gain_dd = dll_gains(multipath.slope("dd", peak, inner, outer), config["bandwidth_hz"], config["damping"], period)
    gain_eml = dll_gains(multipath.slope("eml", peak, inner), config["bandwidth_hz"], config["damping"], period)
    profiles = {0: dd_profile(dd_count=config["dd_count"], cl_thr=255, dll=gain_eml, dd=gain_dd),
                1: dd_profile(dd_en=0, dll=gain_eml)}
    offsets = [-outer, -inner, 0.0, inner, outer]
    delays = config["delays_" + sweep]
    if isinstance(delays, dict):
        delays = [float(d) for d in np.arange(delays["start"], delays["stop"] + delays["step"] / 2, delays["step"])]
    tolerance = config["tolerance_chips"]
    settle, average = config["settle_updates"], config["average_updates"]
    print("dd_envelope: taps at %.4f and %.4f chip, reflection %.2f, %.0f dB-Hz, %.1f Hz DLL (KDD %s, KD %s), "
          "bias over %d updates after %d" % (inner, outer, config["amplitude"], config["cn0_dbhz"],
                                             config["bandwidth_hz"], gain_dd, gain_eml, average, settle))
    print("dd_envelope: tolerance %s chip, from the noise of the mean, the noisy-magnitude shift and rounding"
          % ", ".join("%s %.3f" % item for item in tolerance.items()))

    cases = [(mode, phase, delay) for mode in ("dd", "eml") for phase in config["phases"] for delay in delays]
    rows = []
    batches = (len(cases) + 63) // 64
    size = (len(cases) + batches - 1) // batches
    for start in range(0, len(cases), size):
        batch = cases[start:start + size]
        channels = [CodeChannel(index, 0 if mode == "dd" else 1, peak, offsets, (config["amplitude"], delay, phase),
                                cn0=config["cn0_dbhz"], seed=seed * 1000 + start + index,
                                rate_offset=config["rate_offset_lsb"])
                    for index, (mode, phase, delay) in enumerate(batch)]
        if not run_lockstep("dd_envelope_%s" % sweep, channels, profiles, settle + average):
            return
        for ch, (mode, phase, delay) in zip(channels, batch):
            bias = float(np.mean(ch.errors[settle:]))
            want = multipath.tracking_point(mode, peak, inner, outer, (config["amplitude"], delay, phase))
            on_dd = sum(dd_in_use(u) for u in ch.updates[settle:])
            rows.append((mode, phase, delay, want, bias, on_dd))
            label = "dd_envelope %s phase %.1f delay %.4f" % (mode, phase, delay)
            if mode == "dd":
                check(on_dd == average, "%s: double-delta on %d of the last %d updates" % (label, on_dd, average))
            else:
                check(on_dd == 0, "%s: double-delta in use" % label)
            check(abs(bias - want) <= tolerance[mode], "%s: bias %+.5f chip, model %+.5f" % (label, bias, want))

    print("mode  phase  delay(chip)  model(chip)  bench(chip)  difference  DD updates")
    for mode, phase, delay, want, bias, on_dd in rows:
        print("%-4s  %.1f    %.4f       %+.5f     %+.5f     %+.5f    %d" % (mode, phase, delay, want, bias, bias - want,
                                                                        on_dd))
    for mode, phase, delay, want, bias, _ in rows:
        print("FIGURE dd_envelope %s phase %.1f delay %.4f chip: model %+.5f, bench %+.5f chip (tolerance %.3f)"
              % (mode, phase, delay, want, bias, tolerance[mode]))

# ---------------------------------------------------------------------------
# (e) E6-C-structured secondary sync, with dumps from the model's engine
#
# Primary, secondary and symbol chips are random values of our own, not the published codes.
# Dumps go in back to back, one sync job's time apart per channel, so that every sync result
# is ready at the next pilot dump as it is at the real 1 ms spacing.

E6_CHIPS = 5115
E6_CHIP_RATE = 5.115e6 / (SAMPLES_PER_MS * 1000.0)
E6_CARRIER_HZ = 1278.75e6
E6_SEC_LEN = 100
E6_PILOT_LEN = 4
E6_PROFILE = 2
E6_NOISE_SIGMA = 2.0
E6_RENDER_CHUNK = 1 << 20


def e6_profile():
    """The 10 Hz PLL of default_profile with E6 aiding, PROMPT_SHIFT 3 for the model's sample scale,
    and phase lock at cos 2phi over 0.5 after 8 updates, so that the history starts to fill within
    the pull-in's slow last tens of degrees."""
    words = default_profile(sync_thr=100, bit_thr=4, lock_count=8, loss_count=20, lock_k=3)
    words[9] = 32768 | (3 << 16)
    words[7] = word(int(round(E6_CHIP_RATE * (1 << 20) * SAMPLES_PER_MS * 1000.0 / E6_CARRIER_HZ)), 30)
    words[8] = 1 | (3 << 4) | (3 << 8)
    return words


class E6Satellite:
    """One E6 satellite and the channel that tracks it: codes, signal and start words."""

    def __init__(self, channel, rng, pilot_base, data_base, sec_entry, epoch0, doppler, code_error, phase_error,
                 doppler_error, cn0):
        self.channel = channel
        self.pilot_chips = rng.integers(0, 2, E6_CHIPS)
        self.data_chips = rng.integers(0, 2, E6_CHIPS)
        self.secondary = rng.integers(0, 2, E6_SEC_LEN)
        self.bits = rng.integers(0, 2, 4000)
        self.pilot_base, self.data_base = pilot_base, data_base
        self.sec_entry = sec_entry
        self.epoch0 = epoch0
        self.doppler = doppler
        self.code_error = code_error
        self.phase_error = phase_error
        self.doppler_error = doppler_error
        self.cn0 = cn0
        self.phase0 = float(rng.uniform(0, 2 * math.pi))
        self.chip_rate = E6_CHIP_RATE * (1 + doppler / E6_CARRIER_HZ)

    def codes(self, data_entry):
        from jndmodel.codes import CodeDef
        pilot = CodeDef(E6_CHIPS, a_taps=self.pilot_base, memory=True, sec_entry=self.sec_entry, sec_len=E6_SEC_LEN)
        data = CodeDef(E6_CHIPS, a_taps=self.data_base, memory=True, sec_entry=data_entry, sec_len=1)
        return pilot, data

    def signal(self, data_entry):
        """E6-B-like data with a symbol every epoch and, on the same carrier with the opposite sign,
        the E6-C-like pilot with its 100-chip secondary code."""
        from jndmodel import siggen
        pilot, data = self.codes(data_entry)
        weight = math.sqrt(0.5)
        components = [siggen.Component(data, weight=weight, data_bits=[int(b) for b in self.bits]),
                      siggen.Component(pilot, weight=-weight)]
        return siggen.Signal(components, chip_rate=self.chip_rate, chip0=0.0, doppler=self.doppler,
                             phase0=self.phase0, cn0=self.cn0)

    def start_words(self, start, data_entry):
        """Start on `start` at chip 0 of our epoch 0, which the signal reaches code_error chips earlier."""
        from jndmodel import context, siggen
        pilot, data = self.codes(data_entry)
        cycles = self.doppler * start / (SAMPLES_PER_MS * 1000.0) + self.phase0 / (2 * math.pi) + self.phase_error
        cfg = ((E6_PROFILE << defs.CFG_PROFILE_LSB) | (1 << defs.CFG_DATA_EN)
               | (E6_PILOT_LEN << defs.CFG_PILOT_LEN_LSB) | (1 << defs.CFG_DATA_LEN_LSB))
        return context.make_words(pilot, data, cfg=cfg, carr_rate=siggen.carrier_rate_word(self.doppler + self.doppler_error),
                                  code_rate=siggen.code_rate_word(self.chip_rate), start_phase=int((cycles % 1.0) * (1 << 32)),
                                  start_sample=start)

    def chip0(self, start):
        """The signal's code phase on sample 0 that puts it at epoch0 plus code_error chips on `start`."""
        return self.epoch0 * E6_CHIPS + self.code_error - self.chip_rate * start


def e6_model_run(seed, satellites, start, epochs, data_entry, profile):
    """Samples of one input, then each channel in closed loop through the model's engine and loop.
    Returns the loop reference, the memory and per channel the dumps with their updates and symbols."""
    from dataclasses import replace
    from jndmodel import siggen
    from jndmodel.codes import CodeMemory
    from jndmodel.cond import CondSamples
    from jndmodel.engine import ChannelSim, Command

    memory = CodeMemory()
    for sat in satellites:
        memory.set_memory_code(sat.pilot_base, sat.pilot_chips)
        memory.set_memory_code(sat.data_base, sat.data_chips)
        memory.set_secondary(sat.sec_entry, sat.secondary)
    memory.set_secondary(data_entry, [0])

    # Conditioned samples as the correlators see them with DC removal and the mixer off
    count = start + (epochs + 1) * SAMPLES_PER_MS
    sample_i = np.zeros((1, count), dtype=np.int16)
    sample_q = np.zeros((1, count), dtype=np.int16)
    signals = [sat.signal(data_entry) for sat in satellites]
    for chunk, first in enumerate(range(0, count, E6_RENDER_CHUNK)):
        length = min(E6_RENDER_CHUNK, count - first)
        shifted = [replace(sig, chip0=sat.chip0(start) + sig.chip_rate * first) for sig, sat in zip(signals, satellites)]
        values = siggen.render(shifted, length, noise_sigma=E6_NOISE_SIGMA, seed=seed * 1000 + chunk, memory=memory,
                               start=first)
        i, q = siggen.quantize(values)
        sample_i[0, first:first + length] = 2 * i
        sample_q[0, first:first + length] = 2 * q
    samples = CondSamples(sample_i, sample_q, np.zeros((1, count), dtype=bool))

    ref = LoopRef()
    for index, value in enumerate(profile):
        ref.write_profile(E6_PROFILE, index, value)
    for address, value in enumerate(memory.scode):
        ref.sec_words[address] = value
    runs = {}
    for sat in satellites:
        steps = []

        def loop(record, steps=steps):
            update, symbol, loss = ref.dump(record)
            steps.append((record, update, symbol, loss))
            return (Update(**update) if update else None), symbol

        sim = ChannelSim(sat.channel, samples, memory)
        sim.run(count, [Command(0, "START", sat.start_words(start, data_entry))], loop=loop)
        runs[sat.channel] = steps
    return ref, memory, runs


def test_e6_sync(seed):
    rng = np.random.default_rng(seed + 600)
    start = 1000
    epochs = 240
    data_entry = 7
    # Channel 3's pilot sits across the end of the 4,096-word RAM, as a placed E6 code may
    satellites = [
        E6Satellite(3, rng, 4056, 40, 5, epoch0=61, doppler=2345.0, code_error=0.12, phase_error=0.08,
                    doppler_error=1.0, cn0=47.0),
        E6Satellite(42, rng, 160, 240, 6, epoch0=17, doppler=-1830.0, code_error=-0.2, phase_error=0.47,
                    doppler_error=-0.8, cn0=46.0),
    ]
    profile = e6_profile()
    ref, memory, runs = e6_model_run(seed, satellites, start, epochs, data_entry, profile)

    bench = Bench("e6_sync", seed)
    bench.profile(E6_PROFILE, profile)
    for address, value in enumerate(memory.scode):
        if value:
            bench.sec(address, value)
    steps = sorted((record.sample, channel, record, update, symbol, loss)
                   for channel, run in runs.items() for record, update, symbol, loss in run)
    expected_updates, expected_symbols, expected_losses = [], [], []
    spacing = 300 * len(satellites) + 200
    for _, channel, record, update, symbol, loss in steps:
        bench.dump(record)
        bench.wait(spacing)
        if update:
            expected_updates.append(update)
        if symbol:
            expected_symbols.append(symbol)
        if loss:
            expected_losses.append(channel)
    want_debug = []
    for sat in satellites:
        bench.debug(sat.channel, 13)
        bench.debug(sat.channel, 24)
        want_debug += ref.debug_words(sat.channel)
    events = bench.run()
    compare_run(events, expected_updates, expected_symbols, expected_losses, "e6_sync")
    debug = [value for kind, _, value in events if kind == "DBG"]
    check(debug == want_debug, "e6_sync: debug words 13 and 24 %s, expected %s" % (debug, want_debug))

    # What the stimulus says the model's run must show, channel by channel
    check(not expected_losses, "e6_sync: the model's run lost lock on channels %s" % expected_losses)
    polarities = set()
    for sat in satellites:
        label = "e6_sync ch %d" % sat.channel
        run = runs[sat.channel]
        pilot = [(record, update) for record, update, _, _ in run if update]
        ladders = [update["status"] & 3 for _, update in pilot]
        lock_at = next((k for k, value in enumerate(ladders) if value != PULL_IN), None)
        sync_at = next((k for k, (_, update) in enumerate(pilot) if update["stage_valid"] and update["wipe"]), None)
        check(lock_at is not None, label + ": never reached phase lock")
        check(sync_at is not None, label + ": never synced")
        if lock_at is None or sync_at is None:
            continue
        record, update = pilot[sync_at]
        truth = sat.epoch0 % E6_SEC_LEN
        check(update["pilot_off"] == truth, label + ": pilot offset %d, expected %d" % (update["pilot_off"], truth))
        check(update["data_off"] == 0, label + ": data offset %d, expected 0" % update["data_off"])
        check(update["long"] == 1, label + ": long stage not requested with wipe-on")
        check(sync_at - lock_at <= 128 + 2,
              label + ": sync %d pilot updates after phase lock, expected the first full history" % (sync_at - lock_at))
        polarities.add(update["polarity"])
        wiped = [rec for rec, _ in pilot[sync_at + 1:] if rec.wipe]
        check(len(wiped) >= 10, label + ": %d pilot dumps with wipe-on" % len(wiped))
        positive = sum(1 for rec in wiped if rec.acc[defs.ACC_PILOT_PROMPT][0] > 0)
        check(positive == len(wiped), label + ": wiped pilot prompt positive on %d of %d dumps" % (positive, len(wiped)))
        long_dumps = [rec for rec in wiped if rec.long and rec.pilot_len == E6_PILOT_LEN]
        check(len(long_dumps) > 0, label + ": no pilot dump over %d epochs" % E6_PILOT_LEN)
        check(ladders[-1] == LOCKED, label + ": ladder %d at the end, expected locked" % ladders[-1])
        # The data prompt carries the symbol of its epoch; with the pilot prompt wiped onto +I, the data
        # arm (opposite sign to the pilot) reads -1 for bit 0
        symbols = [symbol for _, _, symbol, _ in run if symbol]
        agree = 0
        for symbol in symbols:
            record = next(rec for rec, _, sym, _ in run if sym is symbol)
            epoch = int(round((record.sample - start) / SAMPLES_PER_MS)) - 1
            bit = int(sat.bits[(sat.epoch0 + epoch) % len(sat.bits)])
            agree += int((record.acc[defs.ACC_DATA_PROMPT][0] < 0) == (bit == 0))
        check(len(symbols) >= 30, label + ": %d symbols" % len(symbols))
        check(agree == len(symbols), label + ": %d of %d symbols carry the sent bit" % (agree, len(symbols)))
        print("%s: phase lock at pilot update %d, sync at %d (offset %d, polarity %d), %d wiped dumps, %d symbols"
              % (label, lock_at, sync_at, update["pilot_off"], update["polarity"], len(wiped), len(symbols)))
    check(polarities == {0, 1}, "e6_sync: polarities %s, the stimulus should give both" % sorted(polarities))
    print("e6_sync: %d dumps, %d updates, %d symbols" % (len(steps), len(expected_updates), len(expected_symbols)))


# ---------------------------------------------------------------------------
# Profile write against an issue

def test_prof_race(seed):
    """One profile word rewritten in every cycle from the dump's post to well after its issue, one
    channel per cycle: each update must equal the model's with the old word or with the new one,
    and the old one is used up to some cycle and the new one from the next."""
    rng = np.random.default_rng(seed)
    bench = Bench("prof_race", seed)
    old = default_profile()
    bench.profile(PROFILE, old)
    # Tap selection and gains of the DLL and PLL, each word read by several stages
    rewrites = [(8, 0 | (4 << 4) | (8 << 8)), (0, word(12000, 13)), (5, word(300, 0))]
    choices = []
    channel = 0
    for index, value in rewrites:
        new = list(old)
        new[index] = value
        for delay in range(24):
            acc = prompt_acc(rng, AMPLITUDE, rng.uniform(-0.3, 0.3), AMPLITUDE / 8, tau=rng.uniform(-0.4, 0.4))
            record = make_dump(channel, sample=1000, acc=acc, gen=3, first=1, carr=int(rng.integers(-(1 << 40), 1 << 40)),
                               code=int(rng.integers(0, 1 << 31)), sec=(4 << 8) | (4 << 24))
            wants = []
            for words in (old, new):
                ref = LoopRef()
                for position, value_word in enumerate(words):
                    ref.write_profile(PROFILE, position, value_word)
                wants.append(ref.dump(record)[0])
            check(wants[0] != wants[1], "prof_race: word %d gives the same update either way" % index)
            bench.dump(record)
            bench.wait(delay)
            bench.profile_word(PROFILE, index, value)
            bench.quiesce()
            bench.profile_word(PROFILE, index, old[index])
            choices.append((index, delay, channel, wants))
            channel = (channel + 1) % 64
    events = bench.run()
    updates = [Update.unpack(value) for kind, _, value in events if kind == "UPD"]
    check(len(updates) == len(choices), "prof_race: %d updates, expected %d" % (len(updates), len(choices)))
    seen = {}
    for (index, delay, channel, wants), got in zip(choices, updates):
        got = got.__dict__
        which = [side for side, want in enumerate(wants) if all(got[key] == want[key] for key in want)]
        check(len(which) == 1, "prof_race: word %d written %d cycles after the dump gives an update of "
              "neither profile (channel %d)" % (index, delay, channel))
        seen.setdefault(index, []).append(which[0] if which else -1)
    for index, sides in seen.items():
        switch = sides.index(0) if 0 in sides else len(sides)
        check(sides == [1] * switch + [0] * (len(sides) - switch) and 0 < switch < len(sides),
              "prof_race: word %d, old (0) or new (1) profile by write delay %s" % (index, sides))
        print("prof_race: word %d, new profile used for writes up to %d cycles after the dump" % (index, switch - 1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=["sched", "jitter", "sync", "cases", "dd_rand", "dd_mixed", "dd_bandwidth",
                                         "dd_envelope", "dd_envelope_sweep", "e6_sync", "prof_race"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--two-state", type=int, default=None,
                        help="start jnd_loop from a random two-state value with this seed")
    parser.add_argument("--model-only", action="store_true",
                        help="dry run: the model stands in for the RTL, so nothing is checked")
    args = parser.parse_args()
    global TWO_STATE, MODEL_ONLY
    TWO_STATE = args.two_state
    MODEL_ONLY = args.model_only
    os.environ.setdefault("TWO_STATE_MODULE", "jnd_loop")
    {"sched": test_sched, "jitter": test_jitter, "sync": test_sync, "cases": test_cases, "dd_rand": test_dd_rand,
     "dd_mixed": test_dd_mixed, "dd_bandwidth": test_dd_bandwidth, "dd_envelope": test_dd_envelope,
     "dd_envelope_sweep": lambda seed: test_dd_envelope(seed, "sweep"),
     "e6_sync": test_e6_sync, "prof_race": test_prof_race}[args.test](args.seed)
    if MODEL_ONLY:
        print("loop %s: model only, %d failures; nothing was checked against the RTL" % (args.test, len(FAILURES)))
        return 2
    if FAILURES:
        print("loop %s: FAIL (%d)" % (args.test, len(FAILURES)))
        return 1
    print("loop %s: PASS" % args.test)
    return 0


if __name__ == "__main__":
    sys.exit(main())
