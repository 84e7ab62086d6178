#!/usr/bin/env python3
"""Correlator engine bench cases: write a case directory, then check the bench log against the model.

    engine_bench.py gen CASE DIR     samples.txt, scode.txt and script.txt for tb_engine
    engine_bench.py check CASE DIR   replay the logged command and update timing through
                                     jndmodel and compare every dump, capture, refusal,
                                     dump spacing event and codeless tap

Expected values come from the reference model (dv/model/jndmodel), never from the RTL.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.normpath(os.path.join(HERE, "..", "..", "model")))

from jndmodel import defs  # noqa: E402
from jndmodel.codes import CodeDef, CodeMemory, e5b_like  # noqa: E402
from jndmodel.cond import CondSamples  # noqa: E402
from jndmodel.context import make_words, warm_word  # noqa: E402
from jndmodel.engine import ChannelSim, Command, UpdateEvent, code_rate_in_force  # noqa: E402
from jndmodel.records import Capture, DumpRecord, Update  # noqa: E402

CMD = {"START": defs.CMD_START, "STOP": defs.CMD_STOP, "COMMIT": defs.CMD_COMMIT, "RESTART": defs.CMD_RESTART}
RATE_ONE = 1 << 30
CARR_HALF = 1 << 47


class Case:
    """A scripted run of engine 0: host writes and commands, loop updates and epochs."""

    def __init__(self, name, samples, seed, num_inputs=defs.MAX_INPUTS):
        self.name = name
        self.num_inputs = num_inputs
        self.samples = samples
        self.rng = np.random.default_rng(seed)
        self.events = []
        self.updates = []
        self.epochs = []
        self.end = samples - 8
        self.memory = CodeMemory()
        self.tap_window = None
        self.spacing_checked_min = 0
        self.spacing_between_min = {}
        # (channel, samples) pairs: the channel's one update arrives that many samples
        # before the sample of its one stop's write response
        self.stop_arrivals = []

    # stimulus
    def noise(self, amplitude=20, blank_rate=0.02):
        shape = (defs.MAX_INPUTS, self.samples)
        self.i = self.rng.integers(-amplitude, amplitude + 1, shape)
        self.q = self.rng.integers(-amplitude, amplitude + 1, shape)
        self.blank = self.rng.random(shape) < blank_rate
        self.blank[:, :8] = True
        # absent inputs are blanked zeros, as the front end drives them
        self.i[self.num_inputs:, :] = 0
        self.q[self.num_inputs:, :] = 0
        self.blank[self.num_inputs:, :] = True

    def secondary(self, entry, length):
        chips = self.rng.integers(0, 2, length)
        self.memory.set_secondary(entry, chips)

    # host program
    def write(self, sample, channel, words, expect_refused=False):
        for word, value in enumerate(words):
            self.events.append(("W", sample, channel, word, value & 0xFFFFFFFF, expect_refused))

    def write_word(self, sample, channel, word, value, expect_refused=False):
        self.events.append(("W", sample, channel, word, value & 0xFFFFFFFF, expect_refused))

    def command(self, sample, channel, op, expect_refused=None):
        self.events.append(("C", sample, channel, CMD.get(op, op), 0, expect_refused))

    def read(self, sample, channel, word, expect=None):
        self.events.append(("R", sample, channel, word, 0, expect))

    def deposit(self, sample, channel, rail, value):
        self.events.append(("D", sample, channel, rail, value & 0xFFFFFFFF, False))

    def reset(self, sample, cycles):
        self.events.append(("X", sample, 0, cycles, 0, False))

    def hold_mailbox(self, sample, channel, hold):
        self.events.append(("H", sample, channel, 0, int(hold), False))

    def update(self, channel, nth, delay, carr_rate, code_rate, status=0, stage=None, gen_delta=0):
        stage = stage or {}
        update = Update(channel=channel, gen=0, carr_rate=carr_rate & ((1 << 48) - 1), code_rate=code_rate,
                        status=status, stage_valid=int(bool(stage)), pilot_off=stage.get("pilot_off", 0),
                        data_off=stage.get("data_off", 0), polarity=stage.get("polarity", 0),
                        wipe=stage.get("wipe", 0), long=stage.get("long", 0))
        self.updates.append((channel, nth, delay, gen_delta, update))

    def epoch_every(self, first, period):
        self.epochs = list(range(first, self.end - 4, period))

    # files
    def write_files(self, directory):
        os.makedirs(directory, exist_ok=True)
        with open(os.path.join(directory, "params.txt"), "w") as handle:
            handle.write("num_inputs %d\n" % self.num_inputs)
        with open(os.path.join(directory, "samples.txt"), "w") as handle:
            for n in range(self.samples):
                fields = []
                for k in range(defs.MAX_INPUTS):
                    fields += [int(self.i[k, n]), int(self.q[k, n]), int(self.blank[k, n])]
                handle.write(" ".join(str(v) for v in fields) + "\n")
        with open(os.path.join(directory, "scode.txt"), "w") as handle:
            for word in self.memory.scode:
                handle.write("%016x\n" % word)
        with open(os.path.join(directory, "mcode.txt"), "w") as handle:
            for word in self.memory.mcode:
                handle.write("%016x\n" % word)
        with open(os.path.join(directory, "script.txt"), "w") as handle:
            for kind, sample, channel, word, data, _ in sorted(self.events, key=lambda e: e[1]):
                handle.write("%s %d %d %d %x\n" % (kind, sample, channel, word, data))
            for sample in self.epochs:
                handle.write("E %d\n" % sample)
            if self.tap_window:
                handle.write("T %d %d\n" % self.tap_window)
            for channel, nth, delay, gen_delta, update in self.updates:
                handle.write("U %d %d %d %d %x\n" % (channel, nth, delay, gen_delta, update.pack()))
            handle.write("END %d\n" % self.end)


class ReferenceSim(ChannelSim):
    """The model's channel, noting the status word at each epoch edge and the input
    select and code length at each capture, which the spacing and tap checks need."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.edge_status = {}
        self.capture_extra = {}

    def _epoch_edge(self, n, loop, applied_now=()):
        self.edge_status[n] = self.status
        return super()._epoch_edge(n, loop, applied_now)

    def _capture(self, n):
        if self.state == defs.CH_ACTIVE:
            self.capture_extra[n] = (self.ctx.input, self.code_len)
        return super()._capture(n)


def lfsr_code(init_a, init_b, code_len, **extra):
    return e5b_like(init_a, init_b, code_len=code_len, **extra)


def context(pilot, data=None, **fields):
    return make_words(pilot, data, **fields)


def cfg_word(input_index=0, profile=0, pilot_len=1, data_len=1, data_en=1):
    return (defs.cfg_input_bits(input_index) | (profile << defs.CFG_PROFILE_LSB) | (data_en << defs.CFG_DATA_EN)
            | (pilot_len << defs.CFG_PILOT_LEN_LSB) | (data_len << defs.CFG_DATA_LEN_LSB))


# Cases


def case_basic():
    """All eight slots active with different codes, inputs, taps, BOC and stages; epochs throughout."""
    case = Case("basic", 5200, 11)
    case.noise()
    case.secondary(1, 20)
    case.secondary(2, 4)
    # slots 2 and 6 take memory codes, of 200 chips from word 4,094 (wrapping
    # at the end of the RAM) and of 130 chips from word 40
    case.memory.set_memory_code(4094, case.rng.integers(0, 2, 256))
    case.memory.set_memory_code(40, case.rng.integers(0, 2, 192))
    for slot in range(8):
        pilot = lfsr_code(0x1001 + 37 * slot, 0x2A5 + 11 * slot, 61 + 8 * slot, boc=(slot % 3 == 1),
                          sec_entry=1, sec_len=20)
        if slot == 2:
            pilot = CodeDef(code_len=200, a_taps=4094, memory=True, sec_entry=1, sec_len=20)
        if slot == 6:
            pilot = CodeDef(code_len=130, a_taps=40, memory=True, boc=True, sec_entry=1, sec_len=20)
        data = lfsr_code(0x3003 + slot, 0x155 + slot, pilot.code_len, sec_entry=2, sec_len=4, boc=(slot == 5))
        long = slot % 2
        warm = warm_word(ladder=slot % 4, pilot_off=slot, data_off=slot % 4, polarity=slot % 2,
                         wipe=int(slot >= 4), long=long, enable=(slot != 7))
        words = context(pilot, data, cfg=cfg_word(slot % 4, slot % 8, 2 + slot % 3, 3), taps=(-90, -40, 5, 45, 127),
                        carr_rate=(-1) ** slot * (0x123456789 + slot * 0x1111111), code_rate=RATE_ONE + slot * 0x2000000,
                        start_frac=0x9000000 * slot, start_phase=0x1234 * slot, start_sample=160 + 3 * slot,
                        warm=warm)
        case.write(4 + 6 * slot, slot, words)
        case.command(4 + 6 * slot + 5, slot, "START")
    for slot in range(8):
        case.read(120, slot, defs.CTX_STATE, expect=0x101)
        case.read(121, slot, defs.CTX_CODE_RATE)
    case.epoch_every(150, 97)
    return case


def case_doppler_wrap():
    """Doppler sign change on an NCO wrap: half-cycle rates flip sign where the phase sits at the wrap."""
    case = Case("doppler_wrap", 2400, 12)
    case.noise()
    rates = [CARR_HALF, -(CARR_HALF // 2 + 12345), 0x40000000000, -0x40000000000]
    phases = [0, 0x0, 0xFFFFFFF0, 0x00000010]
    for slot, (rate, phase) in enumerate(zip(rates, phases)):
        pilot = lfsr_code(0x1ABC + slot, 0x0F0F + slot, 127)
        words = context(pilot, cfg=cfg_word(slot), carr_rate=rate, code_rate=RATE_ONE, start_phase=phase,
                        start_sample=150 + slot)
        case.write(4 + 6 * slot, slot, words)
        case.command(4 + 6 * slot + 5, slot, "START")
        case.update(slot, 1, 80, -rate, RATE_ONE + 77)
        case.update(slot, 3, 83, rate, RATE_ONE - 99)
    case.epoch_every(151, 29)
    return case


def case_commit_pending_dump():
    """DR-1: a tap-offset commit on a long-stage channel while a dump waits in the mailbox."""
    case = Case("commit_pending_dump", 2600, 13)
    case.noise()
    case.secondary(3, 10)
    pilot = lfsr_code(0x0777, 0x1357, 63, sec_entry=3, sec_len=10)
    warm = warm_word(ladder=3, pilot_off=0, data_off=0, wipe=1, long=1)
    words = context(pilot, cfg=cfg_word(1, 2, 4, 4), carr_rate=0x7654321000, code_rate=RATE_ONE,
                    start_sample=120, warm=warm)
    case.write(4, 0, words)
    case.command(10, 0, "START")
    # pilot dumps every 4 epochs of 63 samples: 372, 624, 876, ...
    case.hold_mailbox(370, 0, True)
    new_taps = context(pilot, cfg=cfg_word(1, 5, 4, 4), taps=(-64, -20, 0, 20, 64), carr_rate=0x1, code_rate=1,
                       start_sample=120, warm=warm)
    case.write_word(380, 0, defs.CTX_TAPS_LO, new_taps[defs.CTX_TAPS_LO])
    case.write_word(381, 0, defs.CTX_TAPS_HI, new_taps[defs.CTX_TAPS_HI])
    case.write_word(382, 0, defs.CTX_CFG, new_taps[defs.CTX_CFG])
    case.command(600, 0, "COMMIT")
    case.write_word(606, 0, defs.CTX_TAPS_HI, 0x11, expect_refused=True)
    case.read(607, 0, defs.CTX_STATE, expect=0x106)
    case.read(400, 0, defs.CTX_LAST_DUMP, expect=0x100)
    case.read(700, 0, defs.CTX_STATUS, expect=0x1234)
    case.read(900, 0, defs.CTX_STATUS, expect=0x5678)
    case.read(470, 0, 27, expect=0)
    case.hold_mailbox(615, 0, False)
    case.update(0, 1, 82, 0x7654321000 + 0x10000, RATE_ONE + 5, status=0x1234)
    case.update(0, 3, 70, 0x7654321000 + 0x20000, RATE_ONE + 9, status=0x5678)
    # a second slot with the commit on its very dump sample region
    pilot_b = lfsr_code(0x0123, 0x0456, 63)
    words_b = context(pilot_b, cfg=cfg_word(2, 1, 2, 2), carr_rate=-0x55555555, code_rate=RATE_ONE,
                      start_sample=140, warm=warm_word(long=1))
    case.write(20, 4, words_b)
    case.command(30, 4, "START")
    case.write_word(500, 4, defs.CTX_TAPS_LO, 0x30201000)
    case.command(512, 4, "COMMIT")
    case.command(513, 4, "COMMIT")
    case.epoch_every(300, 113)
    return case


def case_new_prn():
    """DR-7: a start on a new code after another; early taps read zero before chip 0."""
    case = Case("new_prn", 2600, 14)
    case.noise(amplitude=25)
    first = lfsr_code(0x2001, 0x0101, 101)
    second = lfsr_code(0x1F00, 0x3E01, 89, boc=True)
    taps = (-128, -70, 0, 70, 127)
    case.write(4, 3, context(first, cfg=cfg_word(3), taps=taps, carr_rate=0x2000000000, code_rate=RATE_ONE + 0x123456,
                             start_frac=0xF0000000, start_sample=100))
    case.command(12, 3, "START")
    case.command(700, 3, "STOP")
    case.write(710, 3, context(second, cfg=cfg_word(3), taps=taps, carr_rate=-0x2000000000, code_rate=RATE_ONE,
                               start_frac=0, start_sample=820))
    case.command(730, 3, "START")
    case.read(760, 3, defs.CTX_STATE)
    case.command(1500, 3, "STOP")
    case.write(1510, 3, context(first, cfg=cfg_word(0), taps=taps, carr_rate=0x100, code_rate=2 * RATE_ONE + 5,
                                start_frac=0x80000000, start_sample=1620))
    case.command(1530, 3, "START")
    case.epoch_every(105, 211)
    return case


def case_stop_zero_rate():
    """DR-13: a channel with code rate 0 never dumps; a stop frees it and a new start runs."""
    case = Case("stop_zero_rate", 1800, 15)
    case.noise()
    code = lfsr_code(0x00FF, 0x0F00, 50)
    case.write(4, 5, context(code, cfg=cfg_word(2), carr_rate=0x3000000000, code_rate=0, start_sample=100))
    case.command(12, 5, "START")
    case.command(60, 5, "COMMIT")
    case.command(700, 5, "STOP")
    case.command(720, 5, "STOP")
    case.write_word(730, 5, defs.CTX_CODE_RATE, RATE_ONE)
    case.write_word(731, 5, defs.CTX_START_SAMPLE_LO, 840)
    case.command(740, 5, "START")
    # slot 4 stops exactly on a dump sample (dumps every 100 samples from 250),
    # so that dump is not posted; slot 6 stops with a dump waiting in its
    # mailbox, which is still read afterwards
    hundred = lfsr_code(0x0ABC, 0x0DEF, 100)
    case.write(20, 4, context(hundred, cfg=cfg_word(1), carr_rate=0x1000, code_rate=RATE_ONE, start_sample=150))
    case.command(50, 4, "START")
    case.command(449, 4, "STOP")
    case.write(60, 6, context(hundred, cfg=cfg_word(3), carr_rate=-0x1000, code_rate=RATE_ONE, start_sample=170))
    case.command(90, 6, "START")
    case.hold_mailbox(265, 6, True)
    case.command(330, 6, "STOP")
    case.hold_mailbox(340, 6, False)
    case.epoch_every(90, 150)
    return case


def case_start_lead():
    """Starts inside the lead are refused; refusals by state as well."""
    case = Case("start_lead", 1600, 16)
    case.noise()
    code = lfsr_code(0x0ACE, 0x0BDF, 40)
    base = 100
    sample = base
    for lead in (20, 60, 63, 64, 65, 66, 70, 200):
        case.write(sample, 6, context(code, cfg=cfg_word(0), code_rate=RATE_ONE, start_sample=sample + lead))
        case.command(sample + 10, 6, "START")
        case.command(sample + 14, 6, "STOP")
        sample += 40
    case.command(sample, 6, "COMMIT")
    case.command(sample + 4, 6, "RESTART")
    case.write(sample + 8, 6, context(code, cfg=cfg_word(0), code_rate=RATE_ONE, start_sample=sample + 200))
    case.command(sample + 20, 6, "START")
    case.command(sample + 24, 6, "COMMIT")
    case.command(sample + 28, 6, "START")
    case.command(sample + 32, 6, 7)
    case.command(sample + 300, 6, "RESTART")
    case.epoch_every(200, 150)
    return case


def case_pilot_in_data():
    """10-epoch pilot inside 20-epoch data: only the pilot restarts, DATA_FULL only on whole symbols."""
    case = Case("pilot_in_data", 4200, 17)
    case.noise()
    case.secondary(4, 100)
    case.secondary(5, 20)
    pilot = lfsr_code(0x1111, 0x2222, 31, sec_entry=4, sec_len=100)
    data = lfsr_code(0x3333, 0x0444, 31, sec_entry=5, sec_len=20)
    rate = 0x7C000000
    warm = warm_word(ladder=3, pilot_off=0, data_off=7, wipe=1, long=1)
    case.write(4, 1, context(pilot, data, cfg=cfg_word(1, 0, 10, 20), carr_rate=0x31415926, code_rate=rate,
                             start_sample=100, warm=warm))
    case.command(12, 1, "START")
    warm2 = warm_word(ladder=3, pilot_off=5, data_off=0, wipe=0, long=1)
    case.write(4, 2, context(pilot, data, cfg=cfg_word(2, 0, 10, 20), carr_rate=-0x31415926, code_rate=rate,
                             start_sample=110, warm=warm2))
    case.command(20, 2, "START")
    case.epoch_every(400, 333)
    return case


def case_commit_in_data():
    """A commit 1 epoch into a 4-epoch data / 20-epoch pilot integration applies at the pilot dump."""
    case = Case("commit_in_data", 4200, 18)
    case.noise()
    case.secondary(6, 20)
    case.secondary(7, 4)
    pilot = lfsr_code(0x1A1A, 0x2B2B, 31, sec_entry=6, sec_len=20)
    data = lfsr_code(0x3C3C, 0x0D0D, 31, sec_entry=7, sec_len=4)
    rate = 0x7C000000
    # data symbols one epoch off the pilot integrations, so the commit cuts one short
    warm = warm_word(ladder=3, data_off=1, wipe=1, long=1)
    case.write(4, 2, context(pilot, data, cfg=cfg_word(0, 0, 20, 4), carr_rate=0x2468ACE0, code_rate=rate,
                             start_sample=100, warm=warm))
    case.command(12, 2, "START")
    # epochs of 16 samples from 100: pilot dumps at 420, 740, ...; commit at about 437 (1 epoch in)
    case.write_word(425, 2, defs.CTX_TAPS_LO, 0x10F8F0E8)
    case.write_word(426, 2, defs.CTX_CFG, cfg_word(0, 3, 20, 4))
    case.command(431, 2, "COMMIT")
    case.write_word(900, 2, defs.CTX_CARR_RATE_LO, 0x13579BDF)
    case.write_word(901, 2, defs.CTX_WARM, warm_word(ladder=1, pilot_off=3, long=1))
    case.command(905, 2, "RESTART")
    case.command(909, 2, "COMMIT")
    case.epoch_every(300, 250)
    return case


def case_warm_sec3():
    """Warm start at secondary position 3 of 100 with 20-epoch integrations, then a stage update to short."""
    case = Case("warm_sec3", 15000, 19)
    case.noise()
    case.secondary(8, 100)
    pilot = lfsr_code(0x0F1E, 0x2D3C, 31, sec_entry=8, sec_len=100)
    # 31 chips at 0.344 chips per sample: epochs of 90 samples, longer than the update delay
    rate = 0x160B60B6
    warm = warm_word(ladder=3, pilot_off=3, data_off=3, wipe=1, long=1)
    case.write(4, 7, context(pilot, pilot, cfg=cfg_word(3, 0, 20, 20), carr_rate=0x11111111, code_rate=rate,
                             start_sample=100, warm=warm))
    case.command(12, 7, "START")
    case.update(7, 6, 60, 0x11111111 + 0x100, rate + 3, status=0x0203,
                stage={"pilot_off": 3, "data_off": 3, "wipe": 1, "long": 0})
    case.update(7, 9, 60, 0x11111111 + 0x200, rate + 1, status=0x0000,
                stage={"pilot_off": 50, "data_off": 1, "wipe": 0, "long": 1})
    case.epoch_every(150, 611)
    return case


def case_updates():
    """Late and stale updates, an update on a dump sample, and a restart on the sample of a held update."""
    case = Case("updates", 2600, 20)
    case.noise()
    code = lfsr_code(0x0BAD, 0x0CAB, 84)
    # 84-chip code at exactly one chip per sample from sample 100: dumps at 184, 268, 352, 436, ...
    # so an update computed from one dump applies on the next dump sample
    case.write(4, 0, context(code, cfg=cfg_word(0), carr_rate=0x98765, code_rate=RATE_ONE, start_sample=100))
    case.command(12, 0, "START")
    case.update(0, 1, 80, 0x98765 + 1, RATE_ONE)
    case.update(0, 3, 80, 0x98765 + 2, RATE_ONE + 7)
    case.write_word(360, 0, defs.CTX_CARR_RATE_LO, 0x4444)
    case.write_word(361, 0, defs.CTX_WARM, warm_word(ladder=2, pilot_off=0, long=0))
    case.command(380, 0, "RESTART")
    case.update(0, 6, 40, 0x98765 + 3, RATE_ONE, gen_delta=1)
    case.update(0, 8, 70, 0x98765 + 4, RATE_ONE - 3)
    code_b = lfsr_code(0x0DAD, 0x0CAF, 150)
    case.write(4, 1, context(code_b, cfg=cfg_word(1), carr_rate=-0x98765, code_rate=RATE_ONE, start_sample=120))
    case.command(30, 1, "START")
    case.update(1, 2, 60, -0x98765 - 1, RATE_ONE + 1000, stage={"pilot_off": 0, "long": 0, "wipe": 0})
    case.update(1, 3, 100, -0x98765 - 2, RATE_ONE + 2000)
    case.update(1, 5, 83, -0x98765 - 3, RATE_ONE + 3000)
    case.update(1, 7, 130, -0x98765 - 4, RATE_ONE + 4000)
    case.epoch_every(130, 100)
    return case


def case_update_at_due():
    """An update that arrives during its own apply sample counts as late and applies on the next one."""
    case = Case("update_at_due", 1400, 21)
    case.noise()
    code = lfsr_code(0x0DAD, 0x0CAF, 150)
    case.write(4, 1, context(code, cfg=cfg_word(1), carr_rate=-0x98765, code_rate=RATE_ONE, start_sample=120))
    case.command(30, 1, "START")
    case.update(1, 2, 84, -0x98765 - 3, RATE_ONE + 3000)
    case.update(1, 4, 84, -0x98765 - 5, RATE_ONE + 5000)
    case.epoch_every(130, 10)
    return case


def case_reset_traffic():
    """Engine reset in mid-traffic, with an access in the first cycle after each reset ends."""
    case = Case("reset_traffic", 3400, 22)
    case.noise()
    codes = [lfsr_code(0x0101 + 7 * k, 0x0202 + 5 * k, 97) for k in range(4)]
    for slot in range(4):
        case.write(4 + 6 * slot, slot, context(codes[slot], cfg=cfg_word(slot), carr_rate=0x1234567 * (slot + 1),
                                               code_rate=RATE_ONE, start_sample=150 + slot))
        case.command(4 + 6 * slot + 5, slot, "START")
        case.update(slot, 2, 60, 0x1234567 * (slot + 1) + 99, RATE_ONE + 11)
    # dumps every 97 samples from about 247; the reset falls between two of them
    case.reset(1000, 5)
    case.read(1000, 0, defs.CTX_STATE, expect=0)
    case.read(1001, 1, defs.CTX_STATE, expect=0)
    case.write(1002, 1, context(codes[1], cfg=cfg_word(2), carr_rate=-0x777, code_rate=RATE_ONE,
                                start_sample=1200))
    case.command(1010, 1, "START")
    case.read(1020, 1, defs.CTX_STATE, expect=0x101)
    case.reset(2100, 3)
    case.write(2100, 2, context(codes[2], cfg=cfg_word(1), carr_rate=0x999, code_rate=RATE_ONE + 0x100000,
                                start_sample=2300))
    case.command(2110, 2, "START")
    case.command(2120, 2, "STOP")
    case.command(2130, 2, "START")
    case.read(2140, 2, defs.CTX_STATE, expect=0x301)
    case.epoch_every(170, 101)
    return case


def case_saturation():
    """Accumulators saturate at the 32-bit limits with the sticky flag, and restart clean.

    Slot 0 correlates an all-zero code with a constant sample at zero carrier, so every
    sample adds exactly (465, -31). The bench deposits values near the limits into the
    pilot prompt in mid-integration, and the dump must hold the limits and flag 6.
    """
    case = Case("saturation", 1800, 23)
    case.noise()
    case.i[0, :] = 31
    case.q[0, :] = 0
    case.blank[0, 8:] = False
    zero = CodeDef(code_len=100, a_taps=0x2811, b_taps=0x1225, a_init=0, b_init=0, a_stages=14, b_stages=14)
    case.write(4, 0, context(zero, cfg=cfg_word(0, 0, 4, 4), carr_rate=0, code_rate=RATE_ONE,
                             start_sample=100, warm=warm_word(long=1)))
    case.command(12, 0, "START")
    # SEC_LEN 1 ends every integration after one epoch of 100 samples, at 200, 300, ...
    # A deposit must come after the first sample of an integration, which starts from zero.
    case.deposit(740, 0, 12, 0x7FFFF000)
    case.deposit(740, 0, 13, 0x80000100)
    case.deposit(1140, 0, 10, 0x7FFFFF00)
    case.deposit(1140, 0, 11, 0x80000010)
    other = lfsr_code(0x0707, 0x0A0A, 80)
    case.write(4, 1, context(other, cfg=cfg_word(1), carr_rate=0x55555, code_rate=RATE_ONE, start_sample=110))
    case.command(20, 1, "START")
    case.epoch_every(150, 200)
    # expected accumulator rails of the dump that closes each deposited integration
    case.saturated = {800: {12: 0x7FFFFFFF, 13: 0x80000000}, 1200: {10: 0x7FFFFFFF, 11: 0x80000000}}
    return case


def case_tap():
    """Codeless tap of every slot on every sample of a short run: starts, rate and
    status updates, a restart, a stop and a new start, a code rate held at 0 and one
    above the code NCO's limit, an idle and an armed slot."""
    case = Case("tap", 1700, 24)
    case.noise()
    case.memory.set_memory_code(300, case.rng.integers(0, 2, 200))
    # Each slot's context takes about 9 samples to write, so the slots are 12 apart.
    # slot 0: updates of both rates and the status word, on epochs of about 150
    # samples, longer than the update delay as the engine needs
    code = lfsr_code(0x1357, 0x0246, 151)
    case.write(4, 0, context(code, cfg=cfg_word(0), carr_rate=0x0123456789A, code_rate=RATE_ONE + 0x1234567,
                             start_frac=0x40000000, start_phase=0x89AB, start_sample=200))
    case.command(14, 0, "START")
    case.update(0, 2, 60, 0x0123456789A + 0x777, RATE_ONE + 0x2345678, status=0x0142)
    case.update(0, 5, 83, -0x0123456789A, RATE_ONE - 0x100, status=0x0203)
    # slot 1: BOC code on input 1, negative carrier, update in a long stage
    case.secondary(9, 4)
    boc = lfsr_code(0x0ACE, 0x1BDF, 97, boc=True, sec_entry=9, sec_len=4)
    case.write(16, 1, context(boc, cfg=cfg_word(1, 0, 2, 2), carr_rate=-0x5555555555, code_rate=RATE_ONE - 0x3000000,
                             start_frac=0xC0000000, start_sample=210, warm=warm_word(long=1)))
    case.command(26, 1, "START")
    case.update(1, 1, 70, -0x5555555000, RATE_ONE - 0x2000000, status=0x0001)
    # slot 2: memory code on input 2, restarted with new rates and warm fields
    memory = CodeDef(code_len=200, a_taps=300, memory=True)
    case.write(28, 2, context(memory, cfg=cfg_word(2), carr_rate=0x3000000000, code_rate=RATE_ONE + 0x8000000,
                              start_sample=220))
    case.command(38, 2, "START")
    case.write_word(600, 2, defs.CTX_CARR_RATE_LO, 0x76543210)
    case.write_word(601, 2, defs.CTX_CODE_RATE, RATE_ONE + 0x10000000)
    case.write_word(602, 2, defs.CTX_WARM, warm_word(ladder=1, pilot_off=5))
    case.command(610, 2, "RESTART")
    # slot 3: stopped, then started on another code and input 3
    case.write(40, 3, context(lfsr_code(0x0F0F, 0x3C3C, 75), cfg=cfg_word(0), carr_rate=0x100000,
                              code_rate=RATE_ONE, start_sample=230))
    case.command(50, 3, "START")
    case.command(700, 3, "STOP")
    case.write(710, 3, context(lfsr_code(0x1111, 0x0777, 131), cfg=cfg_word(3), carr_rate=-0x100000,
                               code_rate=RATE_ONE + 0x40000000, start_frac=0x12345678, start_sample=900))
    case.command(730, 3, "START")
    # slot 4: code rate 0, so only the start begins an epoch
    case.write(52, 4, context(lfsr_code(0x0101, 0x0202, 50), cfg=cfg_word(1), carr_rate=0x4000000000, code_rate=0,
                              start_frac=0xFFFFFFF0, start_sample=240))
    case.command(62, 4, "START")
    # slot 6: armed past the window; slot 5 stays idle
    case.write(64, 6, context(code, cfg=cfg_word(2), code_rate=RATE_ONE, start_sample=1660))
    case.command(74, 6, "START")
    # slot 7: a code rate above the limit runs at the limit, up to two chips a sample
    case.write(76, 7, context(lfsr_code(0x2222, 0x0999, 1023), cfg=cfg_word(3), carr_rate=0x1, code_rate=0x90000000,
                              start_frac=0xFFFFFFFF, start_sample=250))
    case.command(86, 7, "START")
    case.epoch_every(160, 211)
    case.tap_window = (90, 1600)
    return case


def case_spacing_short():
    """Pilot dumps closer than the spacing limits: a 64-chip memory code at 1.9 chips per
    sample (dumps 33 or 34 samples apart), 99 and 100 samples apart, and 200, 2,559 and
    2,560 samples apart in phase lock. The 200-sample dumps stop counting once the
    ladder state moves on to sync and locked, and late updates set the ladder state on
    dump samples. A restart and a new start show that the first pilot dump after
    either never counts."""
    case = Case("spacing_short", 11200, 25)
    case.noise()
    case.memory.set_memory_code(500, case.rng.integers(0, 2, 64))
    short = CodeDef(code_len=64, a_taps=500, memory=True)
    fast = int(1.9 * RATE_ONE)
    case.write(4, 0, context(short, cfg=cfg_word(0), carr_rate=0x2000000, code_rate=fast, start_sample=200))
    case.command(14, 0, "START")
    case.command(3000, 0, "RESTART")
    case.command(6000, 0, "STOP")
    case.write_word(6050, 0, defs.CTX_START_SAMPLE_LO, 6300)
    case.command(6100, 0, "START")
    case.write(16, 1, context(lfsr_code(0x0123, 0x0321, 99), cfg=cfg_word(1), code_rate=RATE_ONE, start_sample=210))
    case.command(26, 1, "START")
    case.write(28, 2, context(lfsr_code(0x0456, 0x0654, 100), cfg=cfg_word(2), code_rate=RATE_ONE, start_sample=220))
    case.command(38, 2, "START")
    for slot, length in ((3, 200), (4, 2559), (5, 2560)):
        code = lfsr_code(0x0789 + slot, 0x0987 + slot, length)
        case.write(4 + 12 * slot, slot, context(code, cfg=cfg_word(slot % 4), carr_rate=0x345 * slot,
                                                code_rate=RATE_ONE, start_sample=200 + 10 * slot))
        case.command(14 + 12 * slot, slot, "START")
        case.update(slot, 1, 60, 0x345 * slot, RATE_ONE, status=defs.LADDER_PHASE_LOCK)
    # slot 3 moves on to sync after its sixth dump and to locked after its twentieth
    case.update(3, 6, 60, 0x345 * 3, RATE_ONE, status=defs.LADDER_SYNC)
    case.update(3, 20, 60, 0x345 * 3, RATE_ONE, status=defs.LADDER_LOCKED)
    # slot 6: three epochs of the short code, close to the dump spacing limit
    case.secondary(10, 12)
    short_sec = CodeDef(code_len=64, a_taps=500, memory=True, sec_entry=10, sec_len=12)
    case.write(76, 6, context(short_sec, cfg=cfg_word(2, 0, 3, 3), carr_rate=-0x2000000, code_rate=fast,
                              start_sample=260, warm=warm_word(long=1)))
    case.command(86, 6, "START")
    # slot 7: late updates that take effect on a dump sample, where the status word
    # in force on that sample decides (phase lock on the third dump, sync on the sixth)
    code = lfsr_code(0x0ABC, 0x0CBA, 200)
    case.write(88, 7, context(code, cfg=cfg_word(3), carr_rate=0x777, code_rate=RATE_ONE, start_sample=270))
    case.command(98, 7, "START")
    case.update(7, 2, 199, 0x777, RATE_ONE, status=defs.LADDER_PHASE_LOCK)
    case.update(7, 5, 199, 0x777, RATE_ONE, status=defs.LADDER_SYNC)
    case.epoch_every(500, 1000)
    case.spacing_checked_min = 300
    case.spacing_between_min = {defs.LADDER_PHASE_LOCK: 10, defs.LADDER_SYNC: 10, defs.LADDER_LOCKED: 10}
    return case


def case_spacing_long():
    """1,023-chip codes near one chip per sample. Slots 0 to 3 start in the short
    stage, so their pilot dumps come about 1,000 samples apart and break the rule in
    phase lock. Three of them then reach sync with an update that requests wipe and
    the long stage, and the short dump on which that stage applies, in sync, does not
    count. Slots 4 to 7 run in the long stage at sync and locked with no event.
    Through a restart and a stop and start."""
    case = Case("spacing_long", 12400, 26)
    case.noise()
    case.secondary(11, 12)
    synced_at = {0: 7, 1: 3, 2: 5}
    for slot in range(8):
        code = lfsr_code(0x1001 + 97 * slot, 0x0203 + 31 * slot, 1023, sec_entry=11, sec_len=12)
        long = slot >= 4
        rate = RATE_ONE + (slot - 4) * 0x200000
        case.write(4 + 12 * slot, slot, context(code, cfg=cfg_word(slot % 4, 0, 3, 3), carr_rate=0x10000 * slot,
                                                code_rate=rate, start_sample=200 + 7 * slot,
                                                warm=warm_word(long=int(long))))
        case.command(14 + 12 * slot, slot, "START")
        if long:
            status = defs.LADDER_LOCKED if slot == 7 else defs.LADDER_SYNC
        else:
            status = defs.LADDER_PHASE_LOCK
        case.update(slot, 1, 70, 0x10000 * slot, rate, status=status)
        if slot in synced_at:
            case.update(slot, synced_at[slot], 70, 0x10000 * slot, rate, status=defs.LADDER_SYNC,
                        stage={"wipe": 1, "long": 1})
    case.command(5000, 1, "RESTART")
    case.command(5200, 5, "RESTART")
    case.command(7000, 2, "STOP")
    case.write_word(7050, 2, defs.CTX_START_SAMPLE_LO, 7300)
    case.command(7100, 2, "START")
    case.epoch_every(400, 1500)
    case.spacing_checked_min = 40
    case.spacing_between_min = {defs.LADDER_PHASE_LOCK: 10, defs.LADDER_SYNC: 3}
    return case


def absent_input_script(case, absent):
    """START, COMMIT and RESTART of slot 0 with the shadow CFG naming each input of
    `absent` are refused and change nothing, a STOP is not checked against the
    input, and slot 3 runs on input 1 throughout."""
    code = lfsr_code(0x0C1A, 0x0D2B, 97)
    other = lfsr_code(0x0E3C, 0x0F4D, 89)
    taps = (-90, -30, 0, 30, 90)
    case.write(4, 3, context(other, cfg=cfg_word(1), carr_rate=0x3333333, code_rate=RATE_ONE, start_sample=120))
    case.command(30, 3, "START", expect_refused=False)
    # starts on absent inputs, then one on the last present input
    sample = 40
    for fe_input in absent:
        case.write(sample, 0, context(code, cfg=cfg_word(fe_input), taps=taps, carr_rate=0x1234567,
                                      code_rate=RATE_ONE, start_sample=sample + 150))
        case.command(sample + 30, 0, "START", expect_refused=True)
        case.read(sample + 34, 0, defs.CTX_STATE, expect=0)
        sample += 40
    present = case.num_inputs - 1
    case.write(sample, 0, context(code, cfg=cfg_word(present), taps=taps, carr_rate=0x1234567,
                                  code_rate=RATE_ONE, start_sample=sample + 100))
    case.command(sample + 30, 0, "START", expect_refused=False)
    case.read(sample + 34, 0, defs.CTX_STATE, expect=0x101)
    # the active channel: commits and restarts on absent inputs leave no pending
    # commit or restart, and the dumps keep the old taps and input
    sample += 200
    for fe_input in absent:
        case.write_word(sample, 0, defs.CTX_CFG, cfg_word(fe_input, 3))
        case.write_word(sample + 1, 0, defs.CTX_TAPS_LO, 0x20100000)
        case.command(sample + 4, 0, "COMMIT", expect_refused=True)
        case.read(sample + 8, 0, defs.CTX_STATE, expect=0x102)
        case.command(sample + 12, 0, "RESTART", expect_refused=True)
        case.read(sample + 16, 0, defs.CTX_STATE, expect=0x102)
        sample += 30
    # a commit onto input 0 is taken at the next dump
    case.write_word(sample, 0, defs.CTX_CFG, cfg_word(0, 3))
    case.command(sample + 4, 0, "COMMIT", expect_refused=False)
    case.read(sample + 8, 0, defs.CTX_STATE, expect=0x106)
    sample += 300
    # STOP does not use the shadow, so it stops the channel whatever input it names
    case.write_word(sample, 0, defs.CTX_CFG, cfg_word(absent[0]))
    case.command(sample + 4, 0, "STOP", expect_refused=False)
    case.read(sample + 8, 0, defs.CTX_STATE, expect=0x200)
    case.command(sample + 12, 0, "START", expect_refused=True)
    case.read(sample + 16, 0, defs.CTX_STATE, expect=0x200)
    case.epoch_every(150, 131)
    return sample + 16


def case_absent_input():
    """Six-input build: START, COMMIT and RESTART naming input 6 or 7 are refused."""
    case = Case("absent_input", 1500, 27)
    case.noise()
    absent_input_script(case, (6, 7))
    return case


def case_absent_input_four():
    """Four-input build: START, COMMIT and RESTART naming input 4, 5, 6 or 7 are refused."""
    case = Case("absent_input_four", 2000, 28, num_inputs=4)
    case.noise()
    absent_input_script(case, (4, 5, 6, 7))
    return case


def case_inputs_4_5():
    """Channels on inputs 4 and 5 beside channels on inputs 0 to 3, a commit from
    input 2 onto input 5 and a restart from input 3 onto input 4, with the taps of
    every slot compared, so the input's bit 2 is checked in the tap as well."""
    case = Case("inputs_4_5", 2400, 29)
    case.noise()
    case.memory.set_memory_code(3000, case.rng.integers(0, 2, 128))
    inputs = (4, 5, 4, 5, 0, 1, 2, 3)
    for slot, fe_input in enumerate(inputs):
        pilot = lfsr_code(0x1357 + 29 * slot, 0x0ACE + 13 * slot, 71 + 6 * slot, boc=(slot == 1))
        if slot == 3:
            pilot = CodeDef(code_len=128, a_taps=3000, memory=True)
        words = context(pilot, cfg=cfg_word(fe_input, slot), taps=(-64, -32, 0, 32, 64),
                        carr_rate=(-1) ** slot * (0x2468ACE + slot * 0x1000000), code_rate=RATE_ONE + slot * 0x1000000,
                        start_frac=0x10000000 * slot, start_sample=200 + 3 * slot)
        case.write(4 + 12 * slot, slot, words)
        case.command(14 + 12 * slot, slot, "START", expect_refused=False)
    case.update(0, 2, 70, 0x2468ACE + 0x100, RATE_ONE + 0x10, status=0x0101)
    case.write_word(500, 6, defs.CTX_CFG, cfg_word(5, 6))
    case.command(504, 6, "COMMIT", expect_refused=False)
    case.write_word(700, 7, defs.CTX_CFG, cfg_word(4, 7))
    case.command(704, 7, "RESTART", expect_refused=False)
    case.epoch_every(180, 173)
    case.tap_window = (190, 1300)
    return case


def case_stop_meets_update():
    """A stop discards a held update without a stale count. Slot 0 gets its update in
    the last phase of the sample of the stop's write response, slot 1 a sample
    earlier, and both updates are held when the stop takes effect."""
    case = Case("stop_meets_update", 1200, 23)
    case.noise()
    code = lfsr_code(0x0BAD, 0x0CAB, 84)
    # 84 chips at one chip per sample: the first dump comes 84 samples after the start,
    # and a stop issued at the start of a sample is answered in that sample
    for slot, start, stop, lead in ((0, 100, 220, 0), (1, 150, 300, 1)):
        case.write(4 + 30 * slot, slot, context(code, cfg=cfg_word(slot), carr_rate=0x98765 + slot,
                                                code_rate=RATE_ONE, start_sample=start))
        case.command(12 + 30 * slot, slot, "START", expect_refused=False)
        case.command(stop, slot, "STOP", expect_refused=False)
        case.update(slot, 1, stop - lead - (start + 84), 0x98765 + 0x40, RATE_ONE + 5)
        case.stop_arrivals.append((slot, lead))
    case.epoch_every(130, 100)
    return case


def case_stop_then_update():
    """An update that arrives in the sample after the stop's write response is not held at the
    stop, so it is dropped later and counted stale."""
    case = Case("stop_then_update", 1200, 29)
    case.noise()
    code = lfsr_code(0x0BAD, 0x0CAB, 84)
    start, stop = 100, 220
    case.write(4, 0, context(code, cfg=cfg_word(0), carr_rate=0x98765, code_rate=RATE_ONE, start_sample=start))
    case.command(12, 0, "START", expect_refused=False)
    case.command(stop, 0, "STOP", expect_refused=False)
    case.update(0, 1, stop + 1 - (start + 84), 0x98765 + 0x40, RATE_ONE + 5)
    case.stop_arrivals.append((0, -1))
    case.epoch_every(130, 100)
    return case


CASES = {
    "basic": case_basic,
    "doppler_wrap": case_doppler_wrap,
    "commit_pending_dump": case_commit_pending_dump,
    "new_prn": case_new_prn,
    "stop_zero_rate": case_stop_zero_rate,
    "start_lead": case_start_lead,
    "pilot_in_data": case_pilot_in_data,
    "commit_in_data": case_commit_in_data,
    "warm_sec3": case_warm_sec3,
    "updates": case_updates,
    "update_at_due": case_update_at_due,
    "reset_traffic": case_reset_traffic,
    "saturation": case_saturation,
    "tap": case_tap,
    "spacing_short": case_spacing_short,
    "spacing_long": case_spacing_long,
    "absent_input": case_absent_input,
    "absent_input_four": case_absent_input_four,
    "inputs_4_5": case_inputs_4_5,
    "stop_meets_update": case_stop_meets_update,
    "stop_then_update": case_stop_then_update,
}


# Check


def read_log(directory):
    log = {"cmd": [], "wr": [], "rd": [], "reset": [], "dump": {}, "cap": {}, "upd_dump": {}, "upd": [], "counts": None,
           "end": None, "tap": {}, "spacing": []}
    with open(os.path.join(directory, "log.txt")) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "CMD":
                log["cmd"].append(tuple(int(p) for p in parts[1:5]))
            elif kind == "WR":
                log["wr"].append(tuple(int(p) for p in parts[1:5]))
            elif kind == "RD":
                log["rd"].append((int(parts[1]), int(parts[2]), int(parts[3], 16), int(parts[4])))
            elif kind == "DUMP":
                log["dump"].setdefault(int(parts[1]), []).append(int(parts[2], 16))
            elif kind == "CAP":
                log["cap"].setdefault(int(parts[1]), []).append((int(parts[2]), int(parts[3], 16)))
            elif kind == "UPDDUMP":
                log["upd_dump"][int(parts[1])] = int(parts[3])
            elif kind == "UPD":
                log["upd"].append((int(parts[1]), int(parts[2]), int(parts[3], 16)))
            elif kind == "DEPOSIT":
                pass
            elif kind == "TAP":
                log["tap"].setdefault((int(parts[1]), int(parts[2])), []).append(int(parts[3], 16))
            elif kind == "SPACING":
                log["spacing"].append((int(parts[1]), int(parts[2])))
            elif kind == "RESET":
                log["reset"].append(int(parts[1]))
            elif kind == "COUNTS":
                log["counts"] = tuple(int(p) for p in parts[1:5])
            elif kind == "END":
                log["end"] = int(parts[1])
            else:
                raise ValueError("unparsed log line: " + line.strip())
    return log


def capture_unpack(vector, channel, sample):
    def get(lsb, width):
        return (vector >> lsb) & ((1 << width) - 1)

    return Capture(channel, sample, frac=get(defs.MC_FRAC_LSB, defs.CODE_FRAC_W), chip=get(defs.MC_CHIP_LSB, defs.CHIP_W),
                   pilot_pos=get(defs.MC_POS_LSB, defs.SEC_POS_W), phase=get(defs.MC_PHASE_LSB, defs.CARR_PHASE_W),
                   gen=get(defs.MC_GEN_LSB, defs.GEN_W), state=get(defs.MC_STATE_LSB, defs.CH_STATE_W),
                   cycles=get(defs.MC_CYCLES_LSB, defs.CARR_CYCLES_W),
                   code_rate=get(defs.MC_CODE_RATE_LSB, defs.CODE_RATE_W),
                   carr_rate=get(defs.MC_CARR_RATE_LSB, defs.CARR_RATE_W), status=get(defs.MC_STATUS_LSB, defs.STATUS_W))


def check_deposited(expected, seen, rails):
    """A dump whose integration had deposited accumulators: the other rails match the model,
    the deposited ones hold the given values (None: not checked) and set their flags."""
    failures = []
    flags = 0
    for rail, value in rails.items():
        flags |= 1 << (rail // 2)
        got = seen.acc[rail // 2][rail % 2] & 0xFFFFFFFF
        if value is not None and got != value:
            failures.append("dump %d rail %d: %08x, expected %08x" % (expected.sample, rail, got, value))
    for acc in range(defs.NUM_ACC):
        if (flags >> acc) & 1:
            continue
        if expected.acc[acc] != seen.acc[acc]:
            failures.append("dump %d accumulator %d: %s, expected %s"
                            % (expected.sample, acc, seen.acc[acc], expected.acc[acc]))
    if seen.sat != (expected.sat | flags):
        failures.append("dump %d saturation flags %02x, expected %02x" % (expected.sample, seen.sat, expected.sat | flags))
    for name in ("sample", "gen", "pilot_done", "data_done", "data_full", "blank_count", "carr_rate"):
        if getattr(expected, name) != getattr(seen, name):
            failures.append("dump %d %s differs" % (expected.sample, name))
    return failures


def spacing_events(channel, dumps, edge_status):
    """Pilot dumps that break the spacing rule, as (channel, dump sample), the number of
    pilot dumps the rule was applied to, and the dumps between the two limits as
    (ladder state, dump sample). The first pilot dump after a start or restart never
    counts. The others count below DUMP_SPACING_MIN samples after the previous pilot
    dump, or below SYNC_SPACING_MIN while the status word in force on the dump sample
    shows ladder state phase lock, in which the loop's sync jobs run."""
    events = []
    between = []
    checked = 0
    previous = None
    for record in dumps:
        if not record.pilot_done:
            continue
        if not record.first and previous is not None:
            checked += 1
            spacing = record.sample - previous
            ladder = (edge_status[record.sample] >> defs.ST_LADDER_LSB) & ((1 << defs.LADDER_W) - 1)
            if spacing < defs.DUMP_SPACING_MIN:
                events.append((channel, record.sample))
            elif spacing < defs.SYNC_SPACING_MIN:
                between.append((ladder, record.sample))
                if ladder == defs.LADDER_PHASE_LOCK:
                    events.append((channel, record.sample))
        previous = record.sample
    return events, checked, between


def tap_fields(vector):
    def get(lsb, width):
        return (vector >> lsb) & ((1 << width) - 1)

    return {"carr_phase": get(defs.TAP_CARR_PHASE_LSB, defs.CARR_PHASE_W),
            "carr_rate": get(defs.TAP_CARR_RATE_LSB, defs.CARR_RATE_W), "chip": get(defs.TAP_CHIP_LSB, defs.CHIP_W),
            "code_frac": get(defs.TAP_CODE_FRAC_LSB, defs.CODE_FRAC_W),
            "code_rate": get(defs.TAP_CODE_RATE_LSB, defs.CODE_RATE_W), "epoch": get(defs.TAP_EPOCH_LSB, 1),
            "state": get(defs.TAP_STATE_LSB, defs.CH_STATE_W), "gen": get(defs.TAP_GEN_LSB, defs.GEN_W),
            "input": get(defs.TAP_INPUT_LSB, defs.INPUT_SEL_W), "rest": vector >> defs.TAP_W}


def expected_taps(sim, captures, first, last):
    """Tap fields of samples first to last - 1 from the model's state at the start of
    each sample. A sample begins a primary epoch on a start, or when the advance of
    the sample before it reached the code length."""
    expected = {}
    for n in range(first, last):
        capture = captures[n]
        fields = {"carr_phase": 0, "carr_rate": 0, "chip": 0, "code_frac": 0, "code_rate": 0, "epoch": 0,
                  "state": capture.state, "gen": capture.gen, "input": 0, "rest": 0}
        if capture.state == defs.CH_ACTIVE:
            before = captures[n - 1]
            if before.state != defs.CH_ACTIVE:
                epoch = 1
            else:
                advance = (before.frac + 4 * code_rate_in_force(before.code_rate)) >> 32
                epoch = int(before.chip + advance >= sim.capture_extra[n - 1][1])
            fields.update(carr_phase=capture.phase, carr_rate=capture.carr_rate, chip=capture.chip,
                          code_frac=capture.frac, code_rate=code_rate_in_force(capture.code_rate), epoch=epoch,
                          input=sim.capture_extra[n][0])
        expected[n] = fields
    return expected


def field_diff(expected, seen, kind):
    lines = []
    for name in expected.__dataclass_fields__:
        a, b = getattr(expected, name), getattr(seen, name)
        if a != b:
            lines.append("    %s: expected %s, seen %s" % (name, a, b))
    return "\n".join(lines) or "    (%s fields equal, packing differs)" % kind


def check(case, directory):
    log = read_log(directory)
    failures = []
    if log["end"] is None or log["counts"] is None:
        return ["log has no END or COUNTS line: the simulation did not finish"]

    # host writes: refusals as scripted, and the shadows the commands copied.
    # A reset leaves the shadows undefined, so their words are unknown until written.
    unknown = None
    shadows = {c: [0] * (defs.CTX_RESTART_LAST + 1) for c in range(8)}
    events = sorted(case.events, key=lambda e: e[1])
    writes = [e for e in events if e[0] == "W"]
    if len(log["wr"]) != len(writes):
        failures.append("%d shadow writes scripted, %d logged" % (len(writes), len(log["wr"])))
    if len(log["reset"]) != len([e for e in events if e[0] == "X"]):
        failures.append("resets scripted and logged differ")
    commands = {c: [] for c in range(8)}
    cmd_log = iter(log["cmd"])
    wr_log = iter(log["wr"])
    expected_reads = []
    for kind, sample, channel, word, data, expect in events:
        if kind == "W":
            logged = next(wr_log, None)
            if logged is None:
                break
            refused = logged[2]
            if refused != int(expect):
                failures.append("shadow write ch %d word %d at sample %d: refused %d, expected %d"
                                % (channel, word, logged[3], refused, int(expect)))
            if not refused:
                shadows[channel][word] = data
        elif kind == "C":
            logged = next(cmd_log, None)
            if logged is None:
                failures.append("command ch %d op %d was not answered" % (channel, word))
                break
            words = list(shadows[channel])
            if unknown in words:
                failures.append("case error: command on ch %d with shadow words unknown after a reset" % channel)
            if expect is not None and logged[2] != int(expect):
                failures.append("command ch %d op %d at m=%d: refused %d, the case expects %d"
                                % (channel, word, logged[3], logged[2], int(expect)))
            commands[channel].append((Command(logged[3], word, words), logged[2]))
        elif kind == "R":
            expected_reads.append((channel, word, shadows[channel][word] if word <= defs.CTX_RESTART_LAST
                                   else expect))
        elif kind == "X":
            shadows = {c: [unknown] * (defs.CTX_RESTART_LAST + 1) for c in range(8)}

    # reads: shadow words as written, status words as the case expects
    if len(expected_reads) != len(log["rd"]):
        failures.append("%d reads scripted, %d logged" % (len(expected_reads), len(log["rd"])))
    for (channel, word, expected), logged in zip(expected_reads, log["rd"]):
        if expected is not None and logged[2] != expected:
            failures.append("read ch %d word %d: %08x, expected %08x" % (channel, word, logged[2], expected))

    # updates as sent
    updates = {c: [] for c in range(8)}
    for index, arrival, vector in log["upd"]:
        update = Update.unpack(vector)
        dump_sample = log["upd_dump"][index]
        updates[update.channel].append(UpdateEvent(dump_sample, update, arrival))

    # the model runs from reset to reset; dumps and captures near a reset are not compared
    samples = CondSamples(case.i.astype(np.int64), case.q.astype(np.int64), case.blank.copy())
    total = {"dumps": 0, "captures": 0, "late": 0, "stale": 0, "sat": 0, "spacing": 0, "spacing_checked": 0,
             "between": [0] * (1 << defs.LADDER_W)}
    end = log["end"] - 2
    bounds = [0] + [sample + 1 for sample in log["reset"]] + [end]
    for begin, stop in zip(bounds[:-1], bounds[1:]):
        margin = 4 if stop != end else 1
        for channel in range(8):
            sim = ReferenceSim(channel, samples, case.memory, num_inputs=case.num_inputs)
            plan = [(command, refused) for command, refused in commands[channel] if begin <= command.sample < stop]
            result = sim.run(stop, commands=[command for command, _ in plan],
                             updates=[event for event in updates[channel] if begin <= event.dump_sample < stop],
                             captures=[epoch for epoch in case.epochs if begin <= epoch < stop], begin=begin)
            for command, refused in plan:
                expected = 1 if command in result.refused else 0
                if refused != expected:
                    failures.append("command ch %d op %d at m=%d: refused %d, model %d"
                                    % (channel, command.op, command.sample, refused, expected))
            expected_dumps = [record for record in result.dumps if record.sample < stop - margin]
            seen_dumps = [vector for vector in log["dump"].get(channel, [])
                          if begin < DumpRecord.unpack(vector).sample < stop - margin]
            if len(expected_dumps) != len(seen_dumps):
                failures.append("ch %d from sample %d: %d dumps from the model, %d from the engine"
                                % (channel, begin, len(expected_dumps), len(seen_dumps)))
            for index, (record, vector) in enumerate(zip(expected_dumps, seen_dumps)):
                forced = getattr(case, "saturated", {}).get(record.sample) if channel == 0 else None
                if forced:
                    failures += check_deposited(record, DumpRecord.unpack(vector), forced)
                    total["sat"] += 0 if record.sat else 1
                    continue
                if record.pack() != vector:
                    failures.append("ch %d dump %d (sample %d) differs:\n%s"
                                    % (channel, index, record.sample,
                                       field_diff(record, DumpRecord.unpack(vector), "dump")))
            total["dumps"] += len(seen_dumps)
            events, checked, between = spacing_events(channel, result.dumps, sim.edge_status)
            expected_events = sorted(event for event in events if event[1] < stop - margin)
            for ladder, sample in between:
                if sample < stop - margin:
                    total["between"][ladder] += 1
            seen_events = sorted(event for event in log["spacing"]
                                 if event[0] == channel and begin < event[1] < stop - margin)
            if expected_events != seen_events:
                failures.append("ch %d from sample %d: spacing events at %s, the rule gives %s"
                                % (channel, begin, [s for _, s in seen_events], [s for _, s in expected_events]))
            total["spacing"] += len(seen_events)
            total["spacing_checked"] += checked
            captures = {capture.sample: capture for capture in result.captures}
            for epoch, vector in log["cap"].get(channel, []):
                if not begin <= epoch < stop - margin:
                    continue
                expected = captures.get(epoch)
                if expected is None:
                    failures.append("ch %d: capture at %d not in the model" % (channel, epoch))
                    continue
                if expected.pack() != vector:
                    failures.append("ch %d capture at %d differs:\n%s"
                                    % (channel, epoch,
                                       field_diff(expected, capture_unpack(vector, channel, epoch), "capture")))
                total["captures"] += 1
            total["late"] += result.late
            total["stale"] += result.stale
            total["sat"] += result.saturation_events
    # codeless taps, every slot and sample of the case's window
    if case.tap_window:
        first, last = case.tap_window
        if log["reset"]:
            failures.append("case error: the tap check runs without resets")
        compared = 0
        for channel in range(8):
            sim = ReferenceSim(channel, samples, case.memory, num_inputs=case.num_inputs)
            result = sim.run(end, commands=[command for command, _ in commands[channel]],
                             updates=list(updates[channel]), captures=range(first - 1, last))
            captures = {capture.sample: capture for capture in result.captures}
            for n, fields in expected_taps(sim, captures, first, last).items():
                seen = log["tap"].get((channel, n), [])
                if len(seen) != 1:
                    failures.append("ch %d sample %d: %d taps" % (channel, n, len(seen)))
                    continue
                got = tap_fields(seen[0])
                wrong = ["%s %x, expected %x" % (name, got[name], value) for name, value in fields.items()
                         if got[name] != value]
                if wrong:
                    failures.append("ch %d tap of sample %d: %s" % (channel, n, "; ".join(wrong)))
                compared += 1
        if len(log["tap"]) != 8 * (last - first):
            failures.append("%d taps logged in the window, %d expected" % (len(log["tap"]), 8 * (last - first)))
        print("%s: %d taps compared" % (case.name, compared))

    # updates timed against a stop, which the case needs to have met as planned
    for channel, lead in case.stop_arrivals:
        stops = [m for ch, op, _, m in log["cmd"] if ch == channel and op == defs.CMD_STOP]
        arrivals = [arrival for _, arrival, vector in log["upd"] if Update.unpack(vector).channel == channel]
        if len(stops) != 1 or len(arrivals) != 1 or arrivals[0] != stops[0] - lead:
            failures.append("case error: ch %d updates at %s and stops at %s, not %d samples apart"
                            % (channel, arrivals, stops, lead))

    late, stale, sat, overrun = log["counts"]
    if (late, stale) != (total["late"], total["stale"]):
        failures.append("late/stale events %d/%d, model %d/%d" % (late, stale, total["late"], total["stale"]))
    if sat != total["sat"]:
        failures.append("saturation events %d, model %d" % (sat, total["sat"]))
    if overrun:
        failures.append("%d mailbox overruns" % overrun)
    if total["dumps"] == 0 or total["captures"] == 0:
        failures.append("nothing compared: %d dumps, %d captures" % (total["dumps"], total["captures"]))
    if total["spacing_checked"] < case.spacing_checked_min:
        failures.append("the spacing rule met %d pilot dumps, the case needs %d"
                        % (total["spacing_checked"], case.spacing_checked_min))
    for ladder, needed in case.spacing_between_min.items():
        if total["between"][ladder] < needed:
            failures.append("%d pilot dumps between the spacing limits in ladder state %d, the case needs %d"
                            % (total["between"][ladder], ladder, needed))
    print("%s: spacing rule applied to %d pilot dumps, %d events"
          % (case.name, total["spacing_checked"], total["spacing"]))
    print("%s: pilot dumps between the spacing limits by ladder state 0 to 3: %s"
          % (case.name, " ".join(str(count) for count in total["between"])))
    print("%s: %d dumps, %d captures, %d commands, %d reads compared; late %d stale %d"
          % (case.name, total["dumps"], total["captures"], len(log["cmd"]), len(log["rd"]), late, stale))
    return failures


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("gen", "check") or sys.argv[2] not in CASES:
        print("usage: engine_bench.py gen|check CASE DIR (cases: %s)" % ", ".join(CASES))
        return 2
    case = CASES[sys.argv[2]]()
    if sys.argv[1] == "gen":
        case.write_files(sys.argv[3])
        return 0
    failures = check(case, sys.argv[3])
    for failure in failures:
        print("FAIL " + failure)
    if failures:
        print("%s: %d failures" % (case.name, len(failures)))
        return 1
    print("TEST PASSED %s" % case.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
