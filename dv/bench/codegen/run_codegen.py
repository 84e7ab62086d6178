#!/usr/bin/env python3
"""Runs one code generator scenario and checks the window log against the reference."""

import argparse
import os
import random
import re
import subprocess
import sys
from pathlib import Path

import galois

sys.path.insert(0, str(Path(__file__).resolve().parent))
from codegen_ref import Code, SlotCode, expected_ops, sec_chip  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
BENCH = Path(__file__).resolve().parent
ENGINES = 8
SLOTS = 8
MC_DEPTH = 4096
SC_DEPTH = 128
RATE_ONE = 1 << 30
RATE_MAX = 0x7FFFFFFF
START_LEAD_CYCLES = 64 * 8
WORD_TIME_CYCLES = 256

GF2 = galois.GF(2)

# Polynomials: characteristic-polynomial coefficients, bit k for x^k
E5B_A = 0x2811  # x^14 + x^13 + x^11 + x^4 + 1
E5B_B = 0x1325  # x^14 + x^12 + x^9 + x^8 + x^5 + x^2 + 1
DEG25_A = 0x9  # x^25 + x^3 + 1
DEG25_B = 0x145  # x^25 + x^8 + x^6 + x^2 + 1
L5_A = 0x1601  # x^13 + x^12 + x^10 + x^9 + 1
L5_B = 0x11DB  # x^13 + x^12 + x^8 + x^7 + x^6 + x^4 + x^3 + x + 1


def poly(taps, stages):
    coefficients = [1] + [(taps >> k) & 1 for k in range(stages - 1, -1, -1)]
    return galois.Poly(coefficients, field=GF2)


class Scenario:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.mc_image = [self.rng.getrandbits(64) for _ in range(MC_DEPTH)]
        self.sc_image = [self.rng.getrandbits(64) for _ in range(SC_DEPTH)]
        self.runs = {}
        self.codes = {}
        self.cycle = 0
        self.run_count = {}
        self.end_cycle = None

    def add(self, text):
        self.lines.append(text)

    def wait(self, cycles):
        if cycles > 0:
            self.add(f"wait {cycles}")
            self.cycle += cycles

    def setup(self):
        self.add("reset 5")
        self.cycle += 5
        for address, word in enumerate(self.mc_image):
            self.add(f"mw {address:x} {word:x}")
        for address, word in enumerate(self.sc_image):
            self.add(f"sw {address:x} {word:x}")
        self.add("drain")

    def load(self, engine, slot, slot_code):
        words = slot_code.load_words()
        self.add(f"load {engine} {slot} " + " ".join(f"{word:x}" for word in words))
        self.codes[(engine, slot)] = slot_code

    def load_sync(self, engine, slot, slot_code):
        """Load in the cycle of the slot's own operation, which is the last of its run."""
        words = slot_code.load_words()
        self.add(f"loadsync {engine} {slot} " + " ".join(f"{word:x}" for word in words))
        self.codes[(engine, slot)] = slot_code

    def start(self, engine, slot, rate, frac, ops):
        run = self.run_count.get((engine, slot), -1) + 1
        self.run_count[(engine, slot)] = run
        self.add(f"start {engine} {slot} {rate:x} {frac:x}")
        self.runs[(engine, slot, run)] = {"code": self.codes[(engine, slot)], "rate": rate,
                                          "frac": frac, "min_ops": ops}

    def stop(self, engine, slot):
        self.add(f"stop {engine} {slot}")

    def write(self, path, watchdog):
        self.add("end")
        Path(path).write_text("\n".join(self.lines) + "\n")
        return watchdog


def random_lfsr(rng, allow_short=True):
    stages_a = rng.randint(1, 25)
    stages_b = rng.randint(1, 25)
    code = Code(a_stages=stages_a, b_stages=stages_b,
                a_taps=rng.getrandbits(stages_a) | 1, b_taps=rng.getrandbits(stages_b) | 1,
                a_init=rng.getrandbits(stages_a) or 1, b_init=rng.getrandbits(stages_b) or 1,
                sec_entry=rng.randrange(64), sec_len=rng.randint(0, 128))
    # Garbage above the stage count must be ignored
    code.a_taps |= rng.getrandbits(25) << stages_a & 0x1FFFFFF
    code.a_init |= rng.getrandbits(25) << stages_a & 0x1FFFFFF
    if allow_short:
        code.a_short = rng.choice([0, 0, 1, 2, 3, 5, 7, 11, 50])
    return code


def random_memory(rng):
    return Code(mem=True, a_taps=rng.getrandbits(25), b_taps=rng.getrandbits(25),
                sec_entry=rng.randrange(64), sec_len=rng.randint(0, 128))


# Scenarios
def scenario_lfsr_galois(scenario):
    rng = scenario.rng
    scenario.setup()

    def init(stages):
        return rng.randrange(1, 1 << stages)

    codes = [
        SlotCode(10230, Code(a_taps=E5B_A, b_taps=E5B_B, a_stages=14, b_stages=14, a_init=init(14),
                             b_init=init(14)),
                 Code(a_taps=E5B_A, b_taps=E5B_B, a_stages=14, b_stages=14, a_init=init(14),
                      b_init=init(14))),
        SlotCode((1 << 25) - 1,
                 Code(a_taps=DEG25_A, b_taps=DEG25_B, a_stages=25, b_stages=25, a_init=init(25),
                      b_init=init(25)),
                 Code(a_taps=DEG25_B, b_taps=DEG25_A, a_stages=25, b_stages=25, a_init=init(25),
                      b_init=init(25))),
        SlotCode(10230, Code(a_taps=L5_A, b_taps=L5_B, a_stages=13, b_stages=13, a_init=0x1FFF,
                             b_init=init(13), a_short=8190),
                 Code(a_taps=L5_A, b_taps=L5_B, a_stages=13, b_stages=13, a_init=0x1FFF,
                      b_init=init(13), a_short=8190)),
    ]
    ops = 10240
    for slot, slot_code in enumerate(codes):
        scenario.load(0, slot, slot_code)
        scenario.wait(1)
    scenario.wait(START_LEAD_CYCLES)
    for slot in range(len(codes)):
        scenario.start(0, slot, RATE_ONE, 0, ops)
    scenario.wait(ops * 8 + 64)
    return ops * 8 + 20000


def scenario_trunc_two_chip(scenario):
    rng = scenario.rng
    scenario.setup()
    lengths = [2, 3, 5, 7, 13, 31, 64, 65, 100, 127, 129, 1023]
    for engine in (2, 3):
        scenario.add(f"idleops {engine} 1")
    for slot in range(SLOTS):
        for engine in range(4):
            pilot = random_lfsr(rng)
            data = random_memory(rng) if rng.random() < 0.5 else random_lfsr(rng)
            if engine == 3 and slot == 7:
                pilot.b_stages = 0
            scenario.load(engine, slot, SlotCode(rng.choice(lengths), pilot, data,
                                                 cfg_extra=rng.getrandbits(32)))
        scenario.wait(1)
    scenario.wait(START_LEAD_CYCLES)
    ops = 3000
    for engine in range(4):
        for slot in range(SLOTS):
            if rng.random() < 0.8:
                rate = rng.randrange(RATE_ONE, RATE_MAX + 1)
            else:
                rate = rng.randrange(0, RATE_ONE)
            scenario.start(engine, slot, rate, rng.getrandbits(32), ops)
    scenario.wait(ops * 8 + 64)
    return ops * 8 + 20000


def scenario_mc_streams(scenario):
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    lengths = [10230, 4097, 1023, 65, 64, 130, 2046, 8191]
    for slot in range(SLOTS):
        for engine in range(ENGINES):
            code_len = lengths[(slot + engine) % len(lengths)]
            # Bases near the top of the RAM make the words wrap
            pilot = Code(mem=True, a_taps=rng.choice([rng.randrange(MC_DEPTH), MC_DEPTH - 24]),
                         sec_entry=rng.randrange(64), sec_len=rng.randint(0, 128))
            data = Code(mem=True, a_taps=rng.randrange(MC_DEPTH), sec_entry=rng.randrange(64),
                        sec_len=rng.randint(0, 128))
            scenario.load(engine, slot, SlotCode(code_len, pilot, data))
        scenario.wait(1)
    scenario.wait(START_LEAD_CYCLES - SLOTS)
    ops = 5000
    for engine in range(ENGINES):
        for slot in range(SLOTS):
            scenario.start(engine, slot, RATE_MAX, 0, ops)
    scenario.wait(ops * 8 + 64)
    scenario.add("hammer 0")
    return ops * 8 + 20000


def scenario_start_reload(scenario):
    rng = scenario.rng
    scenario.setup()
    scenario.add("idleops 1 1")
    scenario.add("hammer 1")
    pairs = [
        (SlotCode(1023, random_lfsr(rng), random_lfsr(rng)),
         SlotCode(700, random_memory(rng), random_memory(rng))),
        (SlotCode(300, random_memory(rng), random_memory(rng)),
         SlotCode(511, random_lfsr(rng), random_lfsr(rng))),
        (SlotCode(10230, random_lfsr(rng), random_lfsr(rng)),
         SlotCode(4095, random_lfsr(rng), random_memory(rng))),
        (SlotCode(5000, random_memory(rng), random_lfsr(rng)),
         SlotCode(129, random_memory(rng), random_memory(rng))),
    ]
    rates = [rng.randrange(RATE_ONE // 4, RATE_MAX) for _ in range(SLOTS)]
    fracs = [rng.getrandbits(32) for _ in range(SLOTS)]
    first_ops = [rng.randint(60, 400) for _ in range(SLOTS)]
    ops = 400

    # First codes; slots 4 and 5 are loaded twice in quick succession
    for engine in (0, 1):
        for slot, (first, _) in enumerate(pairs):
            scenario.load(engine, slot, first)
            scenario.wait(1)
        scenario.load(engine, 4, pairs[0][1])
        scenario.wait(1)
        scenario.load(engine, 5, pairs[1][1])
        scenario.wait(3)
        scenario.load(engine, 4, pairs[3][0])
        scenario.wait(2)
        scenario.load(engine, 5, pairs[2][1])
        scenario.wait(1)
    scenario.wait(START_LEAD_CYCLES)
    for engine in (0, 1):
        for slot in range(6):
            scenario.start(engine, slot, rates[slot], fracs[slot], first_ops[slot])

    # Stop and reload each slot after its own number of operations
    events = []
    for engine in (0, 1):
        for slot in range(6):
            events.append((first_ops[slot] * 8 + 8, engine, slot))
    events.sort()
    elapsed = 0
    for at, engine, slot in events:
        scenario.wait(at - elapsed)
        elapsed = at
        scenario.stop(engine, slot)
        second = pairs[slot % 4][1] if slot < 4 else pairs[(slot + 1) % 4][0]
        scenario.load(engine, slot, second)
        scenario.wait(1)
        elapsed += 1
    scenario.wait(START_LEAD_CYCLES)
    for engine in (0, 1):
        for slot in range(6):
            scenario.start(engine, slot, rates[(slot + 3) % SLOTS], fracs[(slot + 5) % SLOTS], ops)
    scenario.wait(ops * 8 + 64)
    scenario.add("hammer 0")
    return ops * 8 + max(first_ops) * 8 + 40000


def scenario_mc_reload_storm(scenario):
    """Slot 0 of every engine runs two memory codes at 2.0 chips per sample
    while the other seven slots are loaded again and again with memory codes,
    so that start fetches pile up when the running codes cross words."""
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    for engine in range(ENGINES):
        scenario.load(engine, 0, SlotCode(rng.choice([10230, 4097, 2046]), random_memory(rng),
                                          random_memory(rng)))
    scenario.wait(START_LEAD_CYCLES)
    ops = 5000
    for engine in range(ENGINES):
        scenario.start(engine, 0, RATE_MAX, 0, ops)
    elapsed = 0
    burst = 0
    while elapsed + 300 < ops * 8:
        for slot in range(1, SLOTS):
            for engine in range(ENGINES):
                scenario.load(engine, slot, SlotCode(rng.randint(100, 10230), random_memory(rng),
                                                     random_memory(rng)))
            scenario.wait(1)
        # Bursts drift against the 256-cycle word time
        gap = 250 + (burst % 3)
        scenario.wait(gap - (SLOTS - 1))
        elapsed += gap
        burst += 1
    scenario.wait(ops * 8 - elapsed + 64)
    scenario.add("hammer 0")
    return ops * 8 + 20000


def scenario_reset_traffic(scenario):
    """Reset in the middle of running codes, fetches and host traffic, then
    the RAMs are written again from the first cycle after the reset and every
    slot starts afresh."""
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    for phase in range(2):
        for slot in range(SLOTS):
            for engine in range(4):
                pilot = random_memory(rng) if rng.random() < 0.6 else random_lfsr(rng)
                data = random_memory(rng) if rng.random() < 0.6 else random_lfsr(rng)
                scenario.load(engine, slot, SlotCode(rng.choice([300, 1023, 4097, 10230]), pilot, data))
            scenario.wait(1)
        scenario.wait(START_LEAD_CYCLES)
        ops = 1500
        for engine in range(4):
            for slot in range(SLOTS):
                scenario.start(engine, slot, rng.randrange(RATE_ONE, RATE_MAX + 1), rng.getrandbits(32),
                               ops if phase else ops // 2)
        if phase == 0:
            scenario.wait(ops * 4 + 16 + rng.randrange(64))
            scenario.add("reset 6")
            scenario.add("hammer 0")
            for address, word in enumerate(scenario.mc_image):
                scenario.add(f"mw {address:x} {word:x}")
            for address, word in enumerate(scenario.sc_image):
                scenario.add(f"sw {address:x} {word:x}")
            scenario.add("drain")
            scenario.add("hammer 1")
        else:
            scenario.wait(ops * 8 + 64)
    scenario.add("hammer 0")
    return 1500 * 16 + 40000


def scenario_load_storm(scenario):
    """Rounds of loads in random order and spacing, each slot started after
    the lead and checked over its first operations, so that the responses of
    a load land in every order before the slot is prepared."""
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    for engine in range(ENGINES):
        scenario.add(f"idleops {engine} {engine % 2}")
    ops = 40
    for _ in range(16):
        orders = [rng.sample(range(SLOTS), SLOTS) for _ in range(ENGINES)]
        for position in range(SLOTS):
            for engine in range(ENGINES):
                pilot = random_memory(rng) if rng.random() < 0.7 else random_lfsr(rng)
                data = random_memory(rng) if rng.random() < 0.7 else random_lfsr(rng)
                code_len = rng.choice([2, 3, 64, 65, 127, 128, 129, 1023, 4097])
                scenario.load(engine, orders[engine][position], SlotCode(code_len, pilot, data))
            scenario.wait(1 + rng.randrange(3))
        scenario.wait(START_LEAD_CYCLES)
        for engine in range(ENGINES):
            for slot in range(SLOTS):
                scenario.start(engine, slot, rng.randrange(0, RATE_MAX + 1), rng.getrandbits(32), ops)
        scenario.wait(ops * 8 + 16)
        for engine in range(ENGINES):
            for slot in range(SLOTS):
                scenario.stop(engine, slot)
        scenario.wait(rng.randrange(8))
    scenario.add("hammer 0")
    return 16 * (ops * 8 + 40 + START_LEAD_CYCLES) + 20000


def scenario_reload_running(scenario):
    """Slots running memory codes at 2.0 chips per sample are loaded with a new
    code in the cycle of their own operation, so that now and then the last
    operation of the old code enters a word and raises a fetch as the load lands."""
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    ops = 64
    for _ in range(16):
        for slot in range(SLOTS):
            for engine in range(ENGINES):
                code_len = rng.choice([200, 1023, 4097, 10230])
                scenario.load_sync(engine, slot, SlotCode(code_len, random_memory(rng),
                                                          random_memory(rng)))
        scenario.wait(START_LEAD_CYCLES)
        for engine in range(ENGINES):
            for slot in range(SLOTS):
                scenario.start(engine, slot, rng.randrange(RATE_ONE * 3 // 2, RATE_MAX + 1),
                               rng.getrandbits(32), ops)
        scenario.wait(ops * 8 + rng.randrange(256))
    for engine in range(ENGINES):
        for slot in range(SLOTS):
            scenario.stop(engine, slot)
    scenario.add("hammer 0")
    return 16 * (ops * 8 + 256 + START_LEAD_CYCLES + 64) + 20000


def scenario_prep_meets_op(scenario):
    """Rounds of loads with idle operations on random cycles, so that an idle
    operation often lands on a slot in the cycle after the slot was prepared,
    while stage 1 still writes it back. Every slot is then started and
    checked over its first operations."""
    rng = scenario.rng
    scenario.setup()
    for engine in range(ENGINES):
        scenario.add(f"idleops {engine} 2")
    ops = 40
    for _ in range(12):
        orders = [rng.sample(range(SLOTS), SLOTS) for _ in range(ENGINES)]
        for position in range(SLOTS):
            for engine in range(ENGINES):
                pilot = random_memory(rng) if rng.random() < 0.5 else random_lfsr(rng)
                data = random_memory(rng) if rng.random() < 0.5 else random_lfsr(rng)
                code_len = rng.choice([2, 3, 64, 65, 129, 1023, 4097])
                scenario.load(engine, orders[engine][position], SlotCode(code_len, pilot, data))
            scenario.wait(1 + rng.randrange(5))
        scenario.wait(START_LEAD_CYCLES)
        for engine in range(ENGINES):
            for slot in range(SLOTS):
                scenario.start(engine, slot, rng.randrange(0, RATE_MAX + 1), rng.getrandbits(32), ops)
        scenario.wait(ops * 8 + 16)
        for engine in range(ENGINES):
            for slot in range(SLOTS):
                scenario.stop(engine, slot)
        scenario.wait(rng.randrange(8))
    return 12 * (ops * 8 + 56 + START_LEAD_CYCLES) + 20000


E6_LEN = 5115
# 5.115 Mchip/s at 56.25 MS/s
E6_RATE = round(5.115e6 / 56.25e6 * RATE_ONE)


def scenario_e6_wrap(scenario):
    """E6-like memory codes, 5,115 chips in 80 words, data and pilot placed
    near the top of the RAM so that both run past word 4,095 into word 0, with
    a 100-chip secondary code on the pilot. Most slots run at 2.0 chips per
    sample for two epochs; a few run at the E6 chip rate from bases that wrap
    within their first words."""
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    words = (E6_LEN + 63) // 64
    fixed = [MC_DEPTH - 40, MC_DEPTH - 1, MC_DEPTH - words + 1, MC_DEPTH - 2]
    rates = {}
    for slot in range(SLOTS):
        for engine in range(ENGINES):
            index = engine * SLOTS + slot
            slow = index % 8 == 5
            if slow:
                pilot_base = MC_DEPTH - rng.randint(1, 7)
                data_base = MC_DEPTH - rng.randint(1, 7)
            elif index < len(fixed):
                pilot_base = fixed[index]
                data_base = fixed[(index + 1) % len(fixed)]
            else:
                pilot_base = MC_DEPTH - rng.randint(1, words - 1)
                data_base = MC_DEPTH - rng.randint(1, words - 1)
            pilot = Code(mem=True, a_taps=pilot_base | rng.getrandbits(13) << 12,
                         sec_entry=rng.randrange(64), sec_len=100)
            data = Code(mem=True, a_taps=data_base, sec_entry=rng.randrange(64), sec_len=0)
            scenario.load(engine, slot, SlotCode(E6_LEN, pilot, data))
            rates[(engine, slot)] = E6_RATE if slow else rng.randrange(RATE_MAX - RATE_ONE // 64,
                                                                      RATE_MAX + 1)
        scenario.wait(1)
    scenario.wait(START_LEAD_CYCLES)
    ops = 5200
    for engine in range(ENGINES):
        for slot in range(SLOTS):
            scenario.start(engine, slot, rates[(engine, slot)], rng.getrandbits(32), ops)
    scenario.wait(ops * 8 + 64)
    scenario.add("hammer 0")
    return ops * 8 + 20000


PRELOAD_ENGINE = 0
PRELOAD_SLOT = 7
# The running slots cross words in the sample of this operation
PRELOAD_OP = 31 + 32 * 3


def scenario_start_preload(scenario):
    """The start-preload worst case. 63 slots run memory codes at 2.0 chips per
    sample, started in one sample so that all 126 streams enter a new word in
    the same samples. In one of those samples the last slot of engine 0 is
    loaded after the other seven slots of its engine have raised their
    fetches, and it is started exactly the start lead (64 samples) after the
    load, with the host, acquisition and sync ports busy throughout."""
    rng = scenario.rng
    scenario.setup()
    scenario.add("hammer 1")
    for slot in range(SLOTS):
        for engine in range(ENGINES):
            if (engine, slot) == (PRELOAD_ENGINE, PRELOAD_SLOT):
                continue
            pilot = Code(mem=True, a_taps=rng.randrange(MC_DEPTH), sec_entry=rng.randrange(64),
                         sec_len=rng.randint(1, 128))
            data = Code(mem=True, a_taps=rng.randrange(MC_DEPTH), sec_entry=rng.randrange(64),
                        sec_len=rng.randint(1, 128))
            scenario.load(engine, slot, SlotCode(E6_LEN, pilot, data))
        scenario.wait(1)
    # Twice the lead, so that the preload slot has the least margin of its engine
    scenario.wait(2 * START_LEAD_CYCLES)
    ops = 400
    scenario.add("phase 0")
    for engine in range(ENGINES):
        for slot in range(SLOTS):
            if (engine, slot) != (PRELOAD_ENGINE, PRELOAD_SLOT):
                scenario.start(engine, slot, RATE_MAX, 0, ops)

    # Load in the cycle of the idle slot's own operation in sample PRELOAD_OP,
    # then start it so that its first operation comes 512 cycles after the load
    scenario.wait(8 * PRELOAD_OP + PRELOAD_SLOT)
    pilot = Code(mem=True, a_taps=MC_DEPTH - 40, sec_entry=rng.randrange(64), sec_len=100)
    data = Code(mem=True, a_taps=MC_DEPTH - 3, sec_entry=rng.randrange(64), sec_len=100)
    scenario.load_sync(PRELOAD_ENGINE, PRELOAD_SLOT, SlotCode(E6_LEN, pilot, data))
    scenario.wait(START_LEAD_CYCLES - 1)
    scenario.start(PRELOAD_ENGINE, PRELOAD_SLOT, RATE_MAX, 0, ops)
    scenario.wait(ops * 8 + 64)
    scenario.add("hammer 0")
    return ops * 8 + 8 * PRELOAD_OP + 20000


SCENARIOS = {
    "prep_meets_op": scenario_prep_meets_op,
    "reload_running": scenario_reload_running,
    "load_storm": scenario_load_storm,
    "reset_traffic": scenario_reset_traffic,
    "mc_reload_storm": scenario_mc_reload_storm,
    "lfsr_galois": scenario_lfsr_galois,
    "trunc_two_chip": scenario_trunc_two_chip,
    "mc_streams": scenario_mc_streams,
    "start_reload": scenario_start_reload,
    "e6_wrap": scenario_e6_wrap,
    "start_preload": scenario_start_preload,
}


# Checks
def read_log(path):
    ops = {}
    unparsed = []
    for line in Path(path).read_text().split("\n"):
        if not line.strip():
            continue
        try:
            fields = [int(value) for value in line.split()]
        except ValueError:
            fields = []
        if len(fields) != 14:
            unparsed.append(line)
            continue
        engine, slot, run, index = fields[:4]
        ops.setdefault((engine, slot, run), {})[index] = fields[4:]
    return ops, unparsed


def check_runs(scenario, log):
    failures = []
    expected_all = {}
    for key, run in scenario.runs.items():
        got = log.get(key, {})
        if len(got) < run["min_ops"]:
            failures.append(f"run {key}: {len(got)} operations logged, at least {run['min_ops']} planned")
            continue
        count = max(got) + 1
        if sorted(got) != list(range(count)):
            failures.append(f"run {key}: operation indices are not contiguous")
            continue
        slot_code = run["code"]
        expected = expected_ops(slot_code, run["rate"], run["frac"], count, scenario.mc_image,
                                scenario.sc_image)
        expected_all[key] = expected
        mismatches = 0
        for index in range(count):
            chip, epoch, win_pilot, valid_pilot, win_data, valid_data, sec_p, sec_d, pos_p, pos_d = got[index]
            want = expected[index]
            problems = []
            if chip != want["chip"]:
                problems.append(f"chip {chip} != {want['chip']}")
            if epoch != want["epoch"]:
                problems.append(f"epoch {epoch} != {want['epoch']}")
            if valid_pilot != want["valid"] or valid_data != want["valid"]:
                problems.append(f"valid {valid_pilot:05b}/{valid_data:05b} != {want['valid']:05b}")
            if (win_pilot & want["valid"]) != want["win_pilot"]:
                problems.append(f"pilot window {win_pilot & want['valid']:05b} != {want['win_pilot']:05b}")
            if (win_data & want["valid"]) != want["win_data"]:
                problems.append(f"data window {win_data & want['valid']:05b} != {want['win_data']:05b}")
            if sec_p != sec_chip(scenario.sc_image, slot_code.pilot.sec_entry, pos_p):
                problems.append(f"pilot secondary chip at {pos_p}")
            if sec_d != sec_chip(scenario.sc_image, slot_code.data.sec_entry, pos_d):
                problems.append(f"data secondary chip at {pos_d}")
            if problems:
                mismatches += 1
                if mismatches <= 5:
                    failures.append(f"run {key} op {index} (prompt {want['prompt']}): " + ", ".join(problems))
        if mismatches > 5:
            failures.append(f"run {key}: {mismatches} mismatching operations in all")
    return failures, expected_all


def check_galois(scenario, log):
    failures = []
    notes = []
    for taps_a, taps_b, stages, slot in ((E5B_A, E5B_B, 14, 0), (DEG25_A, DEG25_B, 25, 1)):
        want = {poly(taps_a, stages), poly(taps_b, stages)}
        for poly_value in want:
            if not poly_value.is_primitive():
                failures.append(f"{poly_value} is not primitive")
        got = log.get((0, slot, 0), {})
        for code, column in (("pilot", 2), ("data", 4)):
            chips = [(got[index][column] >> 2) & 1 for index in range(10230) if index in got]
            if len(chips) != 10230:
                failures.append(f"slot {slot} {code}: {len(chips)} chips logged, 10230 wanted")
                continue
            minimal = galois.berlekamp_massey(GF2(chips))
            factors, multiplicities = minimal.factors()
            notes.append(f"slot {slot} {code}: minimal polynomial of degree {minimal.degree}, "
                         f"factors {', '.join(str(f) for f in factors)}")
            if minimal.degree != 2 * stages or set(factors) != want or any(m != 1 for m in multiplicities):
                failures.append(f"slot {slot} {code}: recurrence {minimal} does not factor into {want}")

    # The short-cycled pair is a plain sum until register A first reloads
    want = {poly(L5_A, 13), poly(L5_B, 13)}
    got = log.get((0, 2, 0), {})
    chips = [(got[index][2] >> 2) & 1 for index in range(8190) if index in got]
    if len(chips) == 8190:
        minimal = galois.berlekamp_massey(GF2(chips))
        factors, _ = minimal.factors()
        notes.append(f"slot 2 pilot, chips 0 to 8189: minimal polynomial of degree {minimal.degree}")
        if minimal.degree != 26 or set(factors) != want:
            failures.append(f"slot 2: first 8,190 chips give {minimal}, expected the product of {want}")
        whole = [(got[index][2] >> 2) & 1 for index in range(10230)]
        if galois.berlekamp_massey(GF2(whole)).degree <= 26:
            failures.append("slot 2: the short cycle left the sequence a plain 26th-order recurrence")
    else:
        failures.append(f"slot 2: {len(chips)} chips logged, 8190 wanted")
    return failures, notes


def coverage_two_chip(scenario, expected_all):
    counts = {"epoch end at step 1": 0, "epoch end at step 2": 0,
              "head reload at step 1": 0, "head reload at step 2": 0,
              "A short cycle at step 1": 0, "A short cycle at step 2": 0}
    for key, expected in expected_all.items():
        slot_code = scenario.runs[key]["code"]
        length = max(slot_code.code_len, 2)
        short = slot_code.pilot.a_short
        for op in expected:
            if op["advance"] != 2:
                continue
            prompt = op["prompt"] % length
            head = (op["prompt"] + 2) % length
            if prompt == length - 1:
                counts["epoch end at step 1"] += 1
            if prompt == length - 2:
                counts["epoch end at step 2"] += 1
            if head == length - 1:
                counts["head reload at step 1"] += 1
            if head == length - 2:
                counts["head reload at step 2"] += 1
            if short and not slot_code.pilot.mem:
                since = head % short if head < length else 0
                if since == short - 1 and head != length - 1:
                    counts["A short cycle at step 1"] += 1
                if since == short - 2 and head != length - 2 and head != length - 1:
                    counts["A short cycle at step 2"] += 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--two-state", type=int, default=None)
    args = parser.parse_args()

    name = f"{args.test}_s{args.seed}" + (f"_x{args.two_state}" if args.two_state is not None else "")
    build = Path(os.environ.get("BUILD", "build")).resolve() / "codegen" / name
    build.mkdir(parents=True, exist_ok=True)
    rtl = Path(os.environ.get("RTL_DIR", "rtl"))
    if not rtl.is_absolute():
        rtl = (ROOT / rtl).resolve()

    scenario = Scenario(args.seed * 1000 + sorted(SCENARIOS).index(args.test))
    watchdog = SCENARIOS[args.test](scenario)
    script = build / "script.txt"
    log_path = build / "windows.log"
    scenario.write(script, watchdog)
    if log_path.exists():
        log_path.unlink()

    sources = ["--timescale", "1ns/1ps", f"+incdir+{rtl}/include", "-F", f"{rtl}/jnd_lib.f",
               "-F", f"{rtl}/jnd_macros.f",
               f"{rtl}/checkers/jnd_ram_sp_chk.sv", f"{rtl}/checkers/jnd_ram_1r1w_chk.sv",
               f"{rtl}/checkers/jnd_lib_binds.sv",
               f"{rtl}/code/jnd_code_rr.v", f"{rtl}/code/jnd_code_fetch.v", f"{rtl}/code/jnd_code_defs.v",
               f"{rtl}/code/jnd_code_step.v", f"{rtl}/code/jnd_code_words.v", f"{rtl}/code/jnd_code_gen.v",
               f"{rtl}/code/jnd_code_ram_bank.v", f"{rtl}/code/jnd_code_ram.v",
               f"{rtl}/checkers/jnd_code_gen_chk.sv", f"{rtl}/checkers/jnd_code_ram_chk.sv",
               str(BENCH / "codegen_binds.sv"), str(BENCH / "tb_codegen.sv"),
               f"+script={script}", f"+log={log_path}", f"+watchdog={watchdog}"]
    command = [str(ROOT / "tools" / "sim.sh"), "--top", "tb_codegen", "--seed", str(args.seed),
               "--build", str(build.parent / "sim")]
    env = dict(os.environ)
    if args.two_state is not None:
        command += ["--two-state", str(args.two_state)]
        env["TWO_STATE_MODULE"] = "jnd_code_gen"
    command += ["--"] + sources
    print(f"codegen {args.test}: seed {args.seed}, build {build}")
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    (build / "sim.log").write_text(result.stdout + result.stderr)
    output = result.stdout + result.stderr
    failures = []
    if result.returncode != 0:
        failures.append(f"simulation exited with {result.returncode}")
    if "TEST PASSED" not in output:
        failures.append("the bench printed no pass line")
    for line in output.split("\n"):
        if re.search(r"error|fatal|assert", line, re.IGNORECASE) and "0 errors" not in line:
            failures.append("simulator: " + line.strip())
    if not log_path.exists():
        failures.append("no window log")
        log = {}
    else:
        log, unparsed = read_log(log_path)
        if unparsed:
            failures.append(f"{len(unparsed)} unparsed log lines, the first: {unparsed[0]!r}")

    run_failures, expected_all = check_runs(scenario, log)
    failures += run_failures
    operations = sum(len(ops) for ops in log.values())
    print(f"checked {operations} operations over {len(scenario.runs)} runs against the reference")

    if args.test == "lfsr_galois":
        galois_failures, notes = check_galois(scenario, log)
        failures += galois_failures
        for note in notes:
            print(note)

    if args.test == "trunc_two_chip":
        counts = coverage_two_chip(scenario, expected_all)
        for name, count in counts.items():
            print(f"cover {name}: {count}")
            if count < 5:
                failures.append(f"cover {name}: only {count} cases")

    if args.test == "reload_running":
        hits = 0
        for (engine, slot, run), expected in expected_all.items():
            if (engine, slot, run + 1) not in scenario.runs:
                continue
            length = max(scenario.runs[(engine, slot, run)]["code"].code_len, 2)
            last = expected[-1]
            before = (last["prompt"] + 2) % length
            after = (last["prompt"] + 2 + last["advance"]) % length
            if before // 64 != after // 64 and after // 64 < (length - 1) // 64:
                hits += 1
        print(f"cover last operations that raise a fetch as the load lands: {hits}")
        if hits < 10:
            failures.append(f"only {hits} last operations raised a fetch")

    if args.test == "start_reload":
        invalid = sum(1 for expected in expected_all.values() for op in expected if op["valid"] != 0b11111)
        print(f"cover operations with invalid taps: {invalid}")
        if invalid < 20:
            failures.append("too few operations with taps before chip 0")

    if args.test == "e6_wrap":
        wrapped = 0
        for key, run in scenario.runs.items():
            expected = expected_all.get(key)
            if not expected:
                continue
            top_chip = min(max(op["prompt"] for op in expected) + 2, E6_LEN - 1)
            bases = (run["code"].pilot.a_taps % MC_DEPTH, run["code"].data.a_taps % MC_DEPTH)
            if all(base + top_chip // 64 >= MC_DEPTH for base in bases):
                wrapped += 1
        print(f"cover runs whose pilot and data codes both ran past word {MC_DEPTH - 1}: "
              f"{wrapped} of {len(scenario.runs)}")
        if wrapped != len(scenario.runs):
            failures.append(f"only {wrapped} runs crossed the end of the RAM")

    if args.test == "start_preload":
        crossing = 0
        for (engine, slot, run), expected in expected_all.items():
            if (engine, slot) == (PRELOAD_ENGINE, PRELOAD_SLOT):
                continue
            op = expected[PRELOAD_OP]
            length = max(scenario.runs[(engine, slot, run)]["code"].code_len, 2)
            before = (op["prompt"] + 2) % length
            after = (op["prompt"] + 2 + op["advance"]) % length
            last_word = (length - 1) // 64
            if before // 64 != after // 64 and after // 64 < last_word:
                crossing += 2
        print(f"cover streams raising a next-word fetch in the sample of the load: {crossing}")
        if crossing != 2 * (ENGINES * SLOTS - 1):
            failures.append(f"{crossing} streams crossed words in the sample of the load, not 126")
        to_start = {int(engine): int(value) for engine, value in
                    re.findall(r"g_engine\[(\d+)\].*least load to start (-?\d+) cycles", output)}
        margins = {int(engine): int(value) for engine, value in
                   re.findall(r"g_engine\[(\d+)\].*least margin from ready to start (-?\d+) cycles",
                              output)}
        if len(to_start) != ENGINES or len(margins) != ENGINES:
            failures.append("the checkers reported no start margins")
        else:
            print(f"preload slot: load to start {to_start[PRELOAD_ENGINE]} cycles, ready "
                  f"{margins[PRELOAD_ENGINE]} cycles before its start, so ready "
                  f"{to_start[PRELOAD_ENGINE] - margins[PRELOAD_ENGINE]} cycles after its load")
            if to_start[PRELOAD_ENGINE] != START_LEAD_CYCLES:
                failures.append(f"the preload slot started {to_start[PRELOAD_ENGINE]} cycles after its "
                                f"load, not at the lead of {START_LEAD_CYCLES}")
            if margins[PRELOAD_ENGINE] < 0:
                failures.append("the preload slot was not ready at its start")

    waits = [int(value) for value in re.findall(r"worst next-word wait (\d+) cycles", output)]
    loads = [int(value) for value in re.findall(r"worst load to ready (\d+) cycles", output)]
    ahead = [int(value) for value in re.findall(r"at most (\d+) grants ahead of a next-word fetch", output)]
    if waits:
        print(f"worst next-word fetch wait {max(waits)} cycles (one word time is {WORD_TIME_CYCLES})")
    if ahead:
        print(f"most grants ahead of a next-word fetch {max(ahead)} (bound 15)")
    if loads:
        print(f"worst load to ready {max(loads)} cycles (start lead {START_LEAD_CYCLES})")
    if args.test in ("mc_streams", "mc_reload_storm", "e6_wrap", "start_preload"):
        if len(waits) != ENGINES or len(loads) != ENGINES:
            failures.append("the checkers reported no fetch waits")
        elif max(waits) >= WORD_TIME_CYCLES:
            failures.append(f"worst next-word wait {max(waits)} is not below one word time")

    meetings = [int(value) for value in re.findall(r"(\d+) operations met an update of their slot", output)]
    if meetings:
        print(f"operations that met an update of their slot: {sum(meetings)}")
    if args.test == "prep_meets_op":
        if len(meetings) != ENGINES:
            failures.append("the checkers reported no count of operations meeting an update")
        elif sum(meetings) < 20:
            failures.append(f"only {sum(meetings)} operations met an update of their slot")

    for failure in failures[:40]:
        print("FAIL " + failure)
    if failures:
        print(f"TEST FAILED: {len(failures)} problems, details in {build}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
