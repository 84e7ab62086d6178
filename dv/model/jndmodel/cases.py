"""Test-case builder and generator: python3 -m jndmodel.cases NAME DIR.

A case definition is dv/tests/cases/NAME.py with a function build(case). The host-program
methods have the same names as the testbench's own case builder (w, we, r, re, rv, wait, reset,
queue, epochs, command, start_channel, profile, check), so a definition that uses only those and
noise() runs under either. Signals come from the model's generator:

    def build(case):
        case.params.update(samples=40000, axi_latency=200)
        case.add_model_signal(0, siggen.Signal([siggen.Component(code)], chip_rate=..., cn0=45))
        case.queue(0, 0x10000, 0x8000)
        case.epochs(8192, 4096)
        case.start_channel(3, context.make_words(code, ...))
        case.wait(30000)

The generator writes fe0.txt .. fe5.txt, params.txt, host.txt and checks.json into DIR.
"""

import importlib.util
import json
import os
import sys
from types import SimpleNamespace

from . import defs, regs, siggen
from .codes import CodeMemory
from .cond import write_fe

REPO = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
CASE_DIR = os.path.join(REPO, "dv", "tests", "cases")


class Case:
    """Stimulus and host program of one top-level test."""

    def __init__(self, name, seed=1, samples=20000):
        self.name = name
        self.reg = SimpleNamespace(**regs.R)
        self.defs = SimpleNamespace(**defs.D)
        self.params = {"phase0": 0, "phase1": 0, "phase2": 0, "phase3": 0, "phase4": 0, "phase5": 0,
                       "samples": samples, "axi_latency": 20, "axi_aw_stall": 0, "axi_w_stall": 0, "axi_b_stall": 0,
                       "seed": seed, "num_inputs": defs.MAX_INPUTS}
        self.signals = [[] for _ in range(defs.MAX_INPUTS)]
        self.sigma = [1.5] * defs.MAX_INPUTS
        self.missing_periods = [set() for _ in range(defs.MAX_INPUTS)]
        self.double_periods = [set() for _ in range(defs.MAX_INPUTS)]
        self.periods = None
        self.host = []
        self.checks = []
        self.memory = CodeMemory()

    # stimulus
    def noise(self, periods, sigma=2.0):
        self.periods = periods
        self.sigma = [sigma] * defs.MAX_INPUTS

    def add_model_signal(self, k, signal):
        self.signals[k].append(signal)

    def missing(self, k, period):
        self.missing_periods[k].add(period)

    def double(self, k, period, i2=None, q2=None):
        self.double_periods[k].add(period)

    # host program
    def w(self, addr, data, strb=None):
        self.host.append(f"W {addr:04x} {data & 0xFFFFFFFF:08x}" + (f" {strb:x}" if strb is not None else ""))

    def we(self, addr, data, strb=None):
        self.host.append(f"WE {addr:04x} {data & 0xFFFFFFFF:08x}" + (f" {strb:x}" if strb is not None else ""))

    def r(self, addr, expected, mask=0xFFFFFFFF):
        self.host.append(f"R {addr:04x} {expected & 0xFFFFFFFF:08x} {mask & 0xFFFFFFFF:08x}")

    def re(self, addr):
        self.host.append(f"RE {addr:04x}")

    def rv(self, addr):
        self.host.append(f"RV {addr:04x}")

    def wait(self, sample):
        self.host.append(f"WAIT {int(sample)}")

    def reset(self, cycles, at_cycle=None):
        self.host.append(f"RESET {int(cycles)}" + (f" {at_cycle}" if at_cycle is not None else ""))

    def comment(self, text):
        self.host.append(f"# {text}")

    def check(self, kind, **arguments):
        self.checks.append(dict(kind=kind, **arguments))

    # register groups
    def cond_reg(self, k, offset):
        return regs.cond(k, offset)

    def queue_reg(self, q, offset):
        return regs.queue(q, offset)

    def channel_reg(self, ch, word):
        return regs.channel_word(ch, word)

    def command(self, ch, op, refused=False):
        (self.we if refused else self.w)(regs.REG_CH_CMD, regs.command(ch, op))

    def start_channel(self, ch, words, refused=False):
        for word, value in enumerate(words):
            self.w(regs.channel_word(ch, word), value)
        self.command(ch, defs.CMD_START, refused)

    def queue(self, q, base, size, read_idx=0):
        self.w(regs.queue(q, regs.Q_RING_BASE), base)
        self.w(regs.queue(q, regs.Q_RING_SIZE), size)
        self.w(regs.queue(q, regs.Q_READ_IDX), read_idx)
        self.w(regs.queue(q, regs.Q_CTRL), 1)

    def epochs(self, start, period):
        self.w(regs.REG_EPOCH_START_LO, start & 0xFFFFFFFF)
        self.w(regs.REG_EPOCH_START_HI, start >> 32)
        self.w(regs.REG_EPOCH_PERIOD, period)
        self.w(regs.REG_EPOCH_CTRL, 1)

    def profile(self, number, words):
        for word, value in enumerate(words):
            self.w(regs.profile_word(number, word), value)

    def load_secondary(self, entry, chips):
        """Store a secondary code through the host window (and in the generator's own copy)."""
        self.memory.set_secondary(entry, chips)
        self.w(regs.REG_SCODE_ADDR, 2 * entry)
        for word in (self.memory.scode[2 * entry], self.memory.scode[2 * entry + 1]):
            self.w(regs.REG_SCODE_DATA_HI, word >> 32)
            self.w(regs.REG_SCODE_DATA_LO, word & 0xFFFFFFFF)

    def load_memory_code(self, base, chips):
        chips = list(chips)
        self.memory.set_memory_code(base, chips)
        self.w(regs.REG_MCODE_ADDR, base)
        for index in range((len(chips) + 63) // 64):
            word = self.memory.mcode[(base + index) % defs.MCODE_DEPTH]
            self.w(regs.REG_MCODE_DATA_HI, word >> 32)
            self.w(regs.REG_MCODE_DATA_LO, word & 0xFFFFFFFF)

    # output
    def render_inputs(self):
        count = self.periods or int(self.params["samples"]) + 64
        seed = int(self.params["seed"])
        inputs = []
        for k in range(defs.MAX_INPUTS):
            values = siggen.render(self.signals[k], count, self.sigma[k], seed * 16 + k, self.memory)
            inputs.append(siggen.fe_input(values, sorted(self.missing_periods[k]), sorted(self.double_periods[k]),
                                          seed * 16 + k))
        return inputs

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        for k, (fe, firsts) in enumerate(self.render_inputs()):
            write_fe(os.path.join(directory, f"fe{k}.txt"), fe, firsts)
        with open(os.path.join(directory, "params.txt"), "w") as handle:
            for key, value in self.params.items():
                if isinstance(value, (list, tuple)):
                    value = " ".join(str(v) for v in value)
                handle.write(f"{key} {value}\n")
        with open(os.path.join(directory, "host.txt"), "w") as handle:
            for line in self.host + ["END"]:
                handle.write(line + "\n")
        with open(os.path.join(directory, "checks.json"), "w") as handle:
            json.dump(self.checks, handle, indent=1)
            handle.write("\n")


def load_definition(name, case_dir=CASE_DIR):
    path = os.path.join(case_dir, f"{name}.py")
    spec = importlib.util.spec_from_file_location(f"jnd_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def generate(name, directory, case_dir=CASE_DIR):
    module = load_definition(name, case_dir)
    case = Case(name, getattr(module, "SEED", 1), getattr(module, "SAMPLES", 20000))
    module.build(case)
    case.write(directory)
    return case


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if len(argv) != 2:
        print("usage: python3 -m jndmodel.cases NAME DIR")
        return 2
    generate(argv[0], argv[1])
    return 0


if __name__ == "__main__":
    sys.exit(main())
