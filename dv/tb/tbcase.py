"""Case builder for the top-level testbench, used by the definitions in dv/tests/cases."""

import json
import os
import re
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

REPO = Path(__file__).resolve().parents[2]

SAMPLE_RATE = 450e6 / 8

# E5b primary code registers (x^14+x^13+x^11+x^4+1 and x^14+x^12+x^9+x^8+x^5+x^2+1)
E5B_TAPS_A = 0x2811
E5B_TAPS_B = 0x1325
E5B_STAGES = 14

# Inputs of the default build, and the first of the two that the four-input build leaves out
MAX_INPUTS = 6
LOW_INPUTS = 4


def load_localparams(*names):
    """Integer localparams of the shared include files, as a namespace."""
    include = Path(os.environ.get("RTL_DIR", REPO / "rtl")) / "include"
    if not include.is_absolute():
        include = REPO / include
    values = {}
    pattern = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in names:
        for match in pattern.finditer((include / name).read_text()):
            key, expression = match.group(1), match.group(2).strip()
            expression = re.sub(r"\d+'h([0-9A-Fa-f_]+)", lambda m: "0x" + m.group(1).replace("_", ""), expression)
            expression = re.sub(r"\d+'d([0-9_]+)", lambda m: m.group(1).replace("_", ""), expression)
            expression = re.sub(r"\d+'b([01_]+)", lambda m: "0b" + m.group(1).replace("_", ""), expression)
            try:
                values[key] = int(eval(expression, {}, dict(values)))
            except Exception:
                pass
    return SimpleNamespace(**values)


def lfsr_sequence(taps, init, stages, count):
    """Output bits u[0..count-1] with u[i+N] = XOR over k of TAPS[k]*u[i+k]."""
    bits = np.zeros(count + stages, dtype=np.uint8)
    for k in range(stages):
        bits[k] = (init >> k) & 1
    tap_list = [k for k in range(stages) if (taps >> k) & 1]
    for i in range(count):
        value = 0
        for k in tap_list:
            value ^= bits[i + k]
        bits[i + stages] = value
    return bits[:count]


def gold_code(taps_a, init_a, taps_b, init_b, stages, length):
    return lfsr_sequence(taps_a, init_a, stages, length) ^ lfsr_sequence(taps_b, init_b, stages, length)


def u32(value):
    return value & 0xFFFFFFFF


def build_inputs(variant):
    """NUM_INPUTS of a build, from the -GNUM_INPUTS line of its file list (6 when it has none)."""
    rtl = Path(os.environ.get("RTL_DIR", REPO / "rtl"))
    if not rtl.is_absolute():
        rtl = REPO / rtl
    listing = rtl / f"jnd_{variant}.f"
    if not listing.exists():
        return MAX_INPUTS
    match = re.search(r"^\s*-GNUM_INPUTS=(\d+)", listing.read_text(), re.MULTILINE)
    return int(match.group(1)) if match else MAX_INPUTS


class Case:
    def __init__(self, name, seed=1, samples=2000):
        self.name = name
        self.reg = load_localparams("jnd_regs.vh")
        self.defs = load_localparams("jnd_defs.vh")
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.params = {
            "phase0": 1,
            "phase1": 6,
            "phase2": 3,
            "phase3": 0,
            "phase4": 4,
            "phase5": 7,
            "num_inputs": MAX_INPUTS,
            "samples": samples,
            "axi_latency": 20,
            "axi_aw_stall": 0,
            "axi_w_stall": 0,
            "axi_b_stall": 0,
            "seed": seed,
        }
        self.host = []
        self.checks = []
        self.notes = []
        self.fe_periods = None
        self.fe = None
        self.sim_options = {}

    # Front end
    @property
    def num_inputs(self):
        return self.params["num_inputs"]

    def phases(self, values):
        """Strobe phases of inputs 0 to 5 on the front-end timeline."""
        for k, value in enumerate(values):
            self.params[f"phase{k}"] = int(value) & 7

    def noise(self, periods, sigma=2.0):
        """Quantized Gaussian noise on all six inputs.

        Inputs 4 and 5 take their noise from a generator of their own, so the stimulus of
        inputs 0 to 3 and every later draw from self.rng are those of a four-input case.
        """
        self.fe_periods = periods
        self.fe = []
        high = np.random.default_rng([self.seed, 0x4E6])
        for k in range(MAX_INPUTS):
            rng = self.rng if k < LOW_INPUTS else high
            i = np.clip(np.round(rng.normal(0, sigma, periods)), -8, 7).astype(np.int64)
            q = np.clip(np.round(rng.normal(0, sigma, periods)), -8, 7).astype(np.int64)
            self.fe.append({"kind": np.full(periods, "N"), "i": i, "q": q,
                            "i2": np.zeros(periods, np.int64), "q2": np.zeros(periods, np.int64)})

    def add_signal(self, fe_input, chips, code_rate, start_sample, doppler_hz=0.0, amplitude=1.5,
                   phase=0.0, quadrature_chips=None, sigma=2.0, epoch_signs=None, quadrature_signs=None,
                   until=None, boc=False, code_doppler=0.0):
        """Adds a spread carrier to an input and requantizes it.

        Chip 0 of the code is processed on start_sample, so front-end period j
        (processed as sample j + FE_DELAY) carries chip (j + FE_DELAY - start) * rate.
        quadrature_chips puts a second code on the Q arm (an E5b-like pilot).
        code_doppler is the chip rate over the carrier frequency: the code then runs
        faster by that fraction of the Doppler.
        """
        periods = self.fe_periods
        code_rate = code_rate * (1.0 + doppler_hz * code_doppler)
        n = np.arange(periods) + self.defs.FE_DELAY - start_sample
        chip_index = np.floor(n * code_rate).astype(np.int64) % len(chips)
        epoch = np.floor(n * code_rate / len(chips)).astype(np.int64)
        signal = (1.0 - 2.0 * chips[chip_index]).astype(np.complex128)
        subcarrier = 1.0
        if boc:
            subcarrier = 1.0 - 2.0 * (np.floor(2 * n * code_rate).astype(np.int64) % 2)
            signal = signal * subcarrier
        if epoch_signs is not None:
            signal = signal * epoch_signs(epoch)
        if quadrature_chips is not None:
            arm = (1.0 - 2.0 * quadrature_chips[chip_index]) * subcarrier
            if quadrature_signs is not None:
                arm = arm * quadrature_signs(epoch)
            signal = signal + 1j * arm
        theta = 2 * np.pi * (doppler_hz * (np.arange(periods) + self.defs.FE_DELAY) / SAMPLE_RATE) + phase
        signal = amplitude * signal * np.exp(1j * theta)
        if until is not None:
            signal[until:] = 0
        self.add_waveform(fe_input, signal, sigma)

    def add_waveform(self, fe_input, signal, sigma=2.0):
        """Adds a complex waveform (one value per front-end period) to an input and requantizes it."""
        periods = self.fe_periods
        entry = self.fe[fe_input]
        if "signal" not in entry:
            entry["signal"] = np.zeros(periods, np.complex128)
            entry["noise"] = (self.rng.normal(0, sigma, periods) + 1j * self.rng.normal(0, sigma, periods))
        entry["signal"] = entry["signal"] + signal
        total = entry["signal"] + entry["noise"] + entry.get("interference", 0)
        entry["i"] = np.clip(np.round(total.real), -8, 7).astype(np.int64)
        entry["q"] = np.clip(np.round(total.imag), -8, 7).astype(np.int64)

    def add_generated(self, fe_input, signals, sigma=2.0, front_end=None):
        """Replaces an input by the model generator's signals (jndmodel.siggen.Signal) in its own noise.

        The generator's sample n is the processed sample, so a Signal's chip0 is its code phase on
        processed sample FE_DELAY and its Doppler, Doppler rate and C/N0 count from processed sample 0.
        A siggen.FrontEnd passes the signals and the noise through the testbench's front-end filter.
        """
        model = str(REPO / "dv" / "model")
        if model not in sys.path:
            sys.path.insert(0, model)
        from jndmodel import siggen
        options = {} if front_end is None else {"front_end": front_end}
        values = siggen.render(signals, self.fe_periods, noise_sigma=sigma, seed=self.seed * 16 + fe_input,
                               start=self.defs.FE_DELAY, **options)
        entry = self.fe[fe_input]
        entry["i"], entry["q"] = siggen.quantize(values)

    def add_interference(self, fe_input, values):
        """Adds complex interference (DME pulses, tones) to an input's signal and noise, and requantizes it."""
        entry = self.fe[fe_input]
        if "noise" not in entry:
            entry["signal"] = np.zeros(self.fe_periods, np.complex128)
            entry["noise"] = entry["i"] + 1j * entry["q"]
        entry["interference"] = entry.get("interference", 0) + np.asarray(values)[:self.fe_periods]
        total = entry["signal"] + entry["noise"] + entry["interference"]
        entry["i"] = np.clip(np.round(total.real), -8, 7).astype(np.int64)
        entry["q"] = np.clip(np.round(total.imag), -8, 7).astype(np.int64)

    def copy_input(self, source, target):
        """Input `target` carries the same sample lines as input `source`."""
        self.fe[target] = {key: (value.copy() if hasattr(value, "copy") else value)
                           for key, value in self.fe[source].items()}

    def missing(self, fe_input, period):
        self.fe[fe_input]["kind"][period] = "M"

    def double(self, fe_input, period, i2, q2):
        entry = self.fe[fe_input]
        entry["kind"][period] = "D"
        entry["i2"][period] = i2
        entry["q2"][period] = q2

    # Time marks on a reset period's own cycle count
    def mark_after_release(self, period, cycle, width=4):
        """A mark rising at fractional `cycle` (from -1 on) of reset period `period`, high for `width` edges.

        The testbench drives these marks one after the other in the order they are added, and so
        the marks held through a reset.
        """
        self.params.setdefault("time_mark_release", []).extend([period, cycle, width])

    def mark_through_reset(self, reset, delay, fall_cycle):
        """A mark rising `delay` cycles after rst_n falls for reset `reset` (0 is the first) and falling
        in cycle `fall_cycle` of the period that follows, so it is high when that reset ends."""
        self.params.setdefault("time_mark_reset", []).extend([reset, delay, fall_cycle])

    # Host program
    def w(self, addr, data, strb=None):
        self.host.append(f"W {addr:04x} {u32(data):08x}" + (f" {strb:x}" if strb is not None else ""))

    def we(self, addr, data, strb=None):
        self.host.append(f"WE {addr:04x} {u32(data):08x}" + (f" {strb:x}" if strb is not None else ""))

    def wv(self, addr, data):
        """A write whose answer the model judges (OKAY or SLVERR)."""
        self.host.append(f"WV {addr:04x} {u32(data):08x}")

    def r(self, addr, expected, mask=0xFFFFFFFF):
        self.host.append(f"R {addr:04x} {u32(expected):08x} {u32(mask):08x}")

    def re(self, addr):
        self.host.append(f"RE {addr:04x}")

    def rv(self, addr):
        self.host.append(f"RV {addr:04x}")

    def wr(self, addr, data, read_addr, expected, mask=0xFFFFFFFF):
        """A write and a read offered together; the read must see the write."""
        self.host.append(f"WR {addr:04x} {u32(data):08x} {read_addr:04x} {u32(expected):08x} {u32(mask):08x}")

    def wait(self, sample):
        self.host.append(f"WAIT {sample}")

    def stream(self, count, pairs):
        """Starts `count` back-to-back writes through (addr, data) pairs, data counting up each round."""
        self.host.append(f"STREAM {count} " + " ".join(f"{addr:04x} {u32(data):08x}" for addr, data in pairs))

    def stream_end(self):
        self.host.append("STREAMEND")

    def rl(self, addr, expected, mask=0xFFFFFFFF, bound=520):
        """A read whose latency from its request the testbench holds to `bound` cycles."""
        self.host.append(f"RL {addr:04x} {u32(expected):08x} {u32(mask):08x} {bound}")

    def wait_irq(self, line, limit):
        """Waits for irq[line], and fails the run if it is not asserted by sample `limit`."""
        self.host.append(f"WAITIRQ {line} {int(limit)}")

    def reset(self, cycles, at_cycle=None):
        self.host.append(f"RESET {cycles}" + (f" {at_cycle}" if at_cycle is not None else ""))

    def comment(self, text):
        self.host.append(f"# {text}")

    # Register groups
    def cond_reg(self, fe_input, offset):
        return self.reg.COND_BASE + self.reg.COND_STRIDE * fe_input + offset

    def blanker_reg(self, fe_input, offset):
        return self.reg.BLANKER_WINDOW + self.reg.BLANK_STRIDE * fe_input + offset

    def notch_reg(self, fe_input, offset):
        return self.reg.NOTCH_WINDOW + self.reg.NOTCH_STRIDE * fe_input + offset

    def blanker(self, fe_input, threshold, pre, post, shift, window=0, train=True, enable=True):
        """Programs a blanker: threshold (multiple of the floor), guards, and the control word last."""
        reg = self.reg
        self.w(self.blanker_reg(fe_input, reg.BLANK_THRESHOLD), int(round(threshold * 16)))
        self.w(self.blanker_reg(fe_input, reg.BLANK_GUARD), (pre << reg.BLANK_PRE_LSB) | (post << reg.BLANK_POST_LSB))
        self.w(self.blanker_reg(fe_input, reg.BLANK_CTRL), (int(enable) << reg.BLANK_EN) | (int(train) << reg.BLANK_TRAIN)
               | (shift << reg.BLANK_SHIFT_LSB) | (window << reg.BLANK_WINDOW_LSB))

    def notch(self, fe_input, section, enable=True, radius=6, step=14, freq=None):
        reg = self.reg
        base = reg.NOTCH_SECTION_STRIDE * section
        if freq is not None:
            self.w(self.notch_reg(fe_input, base + reg.NOTCH0_FREQ), freq)
        self.w(self.notch_reg(fe_input, base + reg.NOTCH0_CTRL), (int(enable) << reg.NOTCH_CTRL_EN)
               | (radius << reg.NOTCH_RADIUS_LSB) | (step << reg.NOTCH_STEP_LSB))

    def queue_reg(self, queue, offset):
        return self.reg.Q_BASE + self.reg.Q_STRIDE * queue + offset

    def channel_reg(self, channel, word):
        return self.reg.CH_BASE + self.reg.CH_STRIDE * channel + 4 * word

    def command(self, channel, op, refused=False):
        value = (op << self.reg.CMD_OP_LSB) | (channel << self.reg.CMD_CH_LSB)
        (self.we if refused else self.w)(self.reg.REG_CH_CMD, value)

    def queue(self, queue, base, size, read_idx=0):
        self.w(self.queue_reg(queue, self.reg.Q_RING_BASE), base)
        self.w(self.queue_reg(queue, self.reg.Q_RING_SIZE), size)
        self.w(self.queue_reg(queue, self.reg.Q_READ_IDX), read_idx)
        self.w(self.queue_reg(queue, self.reg.Q_CTRL), 1)

    def epochs(self, start, period):
        self.w(self.reg.REG_EPOCH_START_LO, start)
        self.w(self.reg.REG_EPOCH_START_HI, start >> 32)
        self.w(self.reg.REG_EPOCH_PERIOD, period)
        self.w(self.reg.REG_EPOCH_CTRL, 1)

    def secondary_entry(self, entry, chips_value):
        """Loads a 128-chip secondary code (chip j is bit j of chips_value)."""
        self.w(self.reg.REG_SCODE_ADDR, 2 * entry)
        for half in range(2):
            word = (chips_value >> (64 * half)) & ((1 << 64) - 1)
            self.w(self.reg.REG_SCODE_DATA_HI, word >> 32)
            self.w(self.reg.REG_SCODE_DATA_LO, word & 0xFFFFFFFF)

    def memory_code(self, base, chips):
        """Stores chips (bit c of word base + c/64) through the code RAM window."""
        words = []
        for index in range((len(chips) + 63) // 64):
            value = 0
            for bit, chip in enumerate(chips[64 * index: 64 * index + 64]):
                value |= int(chip) << bit
            words.append(value)
        self.w(self.reg.REG_MCODE_ADDR, base)
        for value in words:
            self.w(self.reg.REG_MCODE_DATA_HI, value >> 32)
            self.w(self.reg.REG_MCODE_DATA_LO, value & 0xFFFFFFFF)
        return words

    def profile(self, number, words):
        for index, value in enumerate(words):
            self.w(self.reg.PROF_BASE + self.reg.PROF_STRIDE * number + 4 * index, value)

    def channel_words(self, code_len, pilot, data=None, fe_input=0, profile=0, data_en=False,
                      pilot_len=1, data_len=1, sec=0, taps=(-32, -16, 0, 16, 32), a_short=0,
                      carr_rate=0, code_rate=0, start_frac=0, start_phase=0, start_sample=0, warm=0, cfg_extra=0):
        """The 24 shadow words of a channel. pilot and data are (taps_a, init_a, taps_b, init_b, n_a, n_b)."""
        d = self.defs
        data = data or pilot
        cfg = (self.input_cfg(fe_input) | (profile << d.CFG_PROFILE_LSB) | (int(data_en) << d.CFG_DATA_EN)
               | (pilot_len << d.CFG_PILOT_LEN_LSB) | (data_len << d.CFG_DATA_LEN_LSB))
        words = [0] * 24
        words[d.CTX_CFG] = cfg | cfg_extra
        words[d.CTX_CODE_LEN] = code_len
        for base, code in ((d.CTX_PILOT_A_TAPS, pilot), (d.CTX_DATA_A_TAPS, data)):
            taps_a, init_a, taps_b, init_b, n_a, n_b = code
            words[base] = taps_a
            words[base + 1] = taps_b
            words[base + 2] = init_a
            words[base + 3] = init_b
            words[base + 4] = (n_a << d.GEN_A_STAGES_LSB) | (n_b << d.GEN_B_STAGES_LSB)
        words[d.CTX_SEC] = sec
        offsets = [t & 0xFF for t in taps]
        words[d.CTX_TAPS_LO] = offsets[0] | (offsets[1] << 8) | (offsets[2] << 16) | (offsets[3] << 24)
        words[d.CTX_TAPS_HI] = offsets[4]
        words[d.CTX_A_SHORT] = a_short
        rate48 = carr_rate & ((1 << 48) - 1)
        words[d.CTX_CARR_RATE_LO] = rate48 & 0xFFFFFFFF
        words[d.CTX_CARR_RATE_HI] = rate48 >> 32
        words[d.CTX_CODE_RATE] = code_rate
        words[d.CTX_START_FRAC] = start_frac
        words[d.CTX_START_PHASE] = start_phase
        words[d.CTX_START_SAMPLE_LO] = start_sample & 0xFFFFFFFF
        words[d.CTX_START_SAMPLE_HI] = start_sample >> 32
        words[d.CTX_WARM] = warm
        return words

    def input_cfg(self, fe_input):
        """CFG bits that select an input: bits 1 and 0 at CFG_INPUT_LSB, bit 2 at CFG_INPUT_HI."""
        d = self.defs
        return ((fe_input & 3) << d.CFG_INPUT_LSB) | (((fe_input >> 2) & 1) << d.CFG_INPUT_HI)

    def start_channel(self, channel, words):
        for index, value in enumerate(words):
            self.w(self.channel_reg(channel, index), value)
        self.command(channel, self.defs.CMD_START)

    def check(self, kind, **arguments):
        self.checks.append(dict(kind=kind, **arguments))

    def build(self, variant="default", engines=None):
        """Picks the build (rtl/jnd_VARIANT.f) and, for a shorter run, fewer engines than the default."""
        self.sim_options["build"] = variant
        self.params["codeless"] = int(variant not in ("no_codeless", "minimal"))
        self.params["num_inputs"] = build_inputs(variant)
        if engines is not None:
            self.sim_options["engines"] = engines
            self.params["num_engines"] = engines

    # Codeless monitor
    def monitor_reg(self, offset):
        return self.reg.CODELESS_WINDOW + offset

    def monitor(self, **settings):
        """Writes monitor registers by name (ctrl, aid, chip_ratio, ..., alarm_mask), loop and alarm
        settings first and MON_CTRL last, so the run starts once, after the last write."""
        order = ["pll_k1", "pll_k2", "sll_k1", "sll_tap", "pres_thr", "asym_thr", "power_min", "alarm_mask",
                 "aid", "chip_ratio", "carr_ratio", "code_offset", "carr_offset", "spacing", "subcarrier", "ctrl"]
        unknown = set(settings) - set(order)
        if unknown:
            raise ValueError(f"unknown monitor settings {sorted(unknown)}")
        for name in order:
            if name in settings:
                self.w(self.monitor_reg(getattr(self.reg, "MON_" + name.upper())), settings[name])

    # Output
    def write(self, directory):
        directory = Path(directory)
        directory.mkdir(parents=True, exist_ok=True)
        for stale in ("host_log.txt", "axi_writes.txt", "axi_times.txt", "irq_log.txt", "pps_log.txt", "run_end.txt",
                      "read_latency.txt"):
            (directory / stale).unlink(missing_ok=True)
        if self.fe is None:
            self.noise(self.params["samples"] + 64)
        for k, entry in enumerate(self.fe):
            lines = []
            for j in range(self.fe_periods):
                kind = entry["kind"][j]
                if kind == "D":
                    lines.append(f"D {entry['i'][j]} {entry['q'][j]} {entry['i2'][j]} {entry['q2'][j]}")
                elif kind == "M":
                    lines.append("M 0 0")
                else:
                    lines.append(f"N {entry['i'][j]} {entry['q'][j]}")
            (directory / f"fe{k}.txt").write_text("\n".join(lines) + "\n")
        params = []
        for key, value in self.params.items():
            if isinstance(value, (list, tuple)):
                value = " ".join(str(v) for v in value)
            params.append(f"{key} {value}")
        (directory / "params.txt").write_text("\n".join(params) + "\n")
        (directory / "host.txt").write_text("\n".join(self.host + ["END"]) + "\n")
        (directory / "checks.json").write_text(json.dumps(self.checks, indent=1) + "\n")
        options = dict(self.sim_options)
        options.setdefault("seed", self.seed)
        (directory / "sim.json").write_text(json.dumps(options) + "\n")


# Values shared by the tracking cases
E5B_CHIP_RATE = 10.23e6 / SAMPLE_RATE


def code_rate_word(chips_per_sample):
    return int(round(chips_per_sample * (1 << 30)))


def carrier_rate_word(doppler_hz):
    return int(round(doppler_hz / SAMPLE_RATE * (1 << 48)))


def e5b_code(init_a, init_b):
    """Code tuple for Case.channel_words: the E5b register pair with the given initial states."""
    return (E5B_TAPS_A, init_a, E5B_TAPS_B, init_b, E5B_STAGES, E5B_STAGES)


def tracking_profile(epoch_seconds):
    """Loop profile words: the 10 Hz third-order PLL of the loop arithmetic, a first-order DLL, E5b aiding."""
    def gain(k, shift):
        return (k & 0xFFFF) | (shift << 16)
    cn0_offset = int(round(-2560 * np.log10(epoch_seconds)))
    return [
        gain(18685, 13),               # PLL_K1
        gain(27950, 5),                # PLL_K2
        gain(10365, 0),                # PLL_K3
        gain(8000, 10),                # FLL_K1
        gain(0, 0),                    # FLL_K2
        gain(4000, 8),                 # DLL_K1
        gain(0, 0),                    # DLL_K2
        gain(8886, 30),                # AIDING
        0 | (4 << 4) | (3 << 8),       # TAPS: early 0, late 4, PROMPT_SHIFT 3
        32768 | (3 << 16),             # PLL_LOCK
        2000,                          # FLL_LOCK
        10 | (20 << 8),                # LADDER
        200 | (40 << 8),               # SYNC: secondary sync off
        (cn0_offset & 0xFFFF) | (4 << 16),  # CN0
        0,
        0,
    ]


def double_delta_profile(words, inner=(1, 3), outer=(0, 4), dd_count=0, cl_thr=255, dll_k1=(4000, 8), dll_k2=(0, 0),
                         enable=True):
    """A copy of profile words with the double-delta fields set: taps, DD_COUNT, CL_THR and the DD gains."""
    words = list(words)
    prompt_shift = (words[8] >> 8) & 0xF
    words[8] = (inner[0] | (inner[1] << 4) | (prompt_shift << 8) | (outer[0] << 12) | (outer[1] << 16)
                | (int(enable) << 24))
    words[11] = (words[11] & 0xFFFF) | (dd_count << 16) | (cl_thr << 24)
    words[14] = (dll_k1[0] & 0xFFFF) | (dll_k1[1] << 16)
    words[15] = (dll_k2[0] & 0xFFFF) | (dll_k2[1] << 16)
    return words


def warm_word(case, ladder=3, pilot_off=0, data_off=0, polarity=0, wipe=True, long=True):
    """CTX_WARM of a warm start in a given ladder state (locked by default, wipe and long stage on)."""
    d = case.defs
    return ((ladder << d.WARM_LADDER_LSB) | (1 << d.WARM_EN) | (pilot_off << d.WARM_PILOT_OFF_LSB)
            | (data_off << d.WARM_DATA_OFF_LSB) | (polarity << d.WARM_POLARITY) | (int(wipe) << d.WARM_WIPE)
            | (int(long) << d.WARM_LONG))


def plain_secondary(case, entry=0):
    """A secondary entry of all zeros, so a SEC_LEN of 1 means no secondary code."""
    case.secondary_entry(entry, 0)
    return (entry << case.defs.SEC_PILOT_IDX_LSB) | (1 << case.defs.SEC_PILOT_LEN_LSB) \
        | (entry << case.defs.SEC_DATA_IDX_LSB) | (1 << case.defs.SEC_DATA_LEN_LSB)


def first_dump_sample(start_sample, code_len, code_rate, start_frac=0):
    """Sample of the first dump: the first sample after the prompt has advanced code_len chips."""
    step = 4 * code_rate
    need = code_len * (1 << 32) - start_frac
    return start_sample + -(-need // step)


class Satellite:
    """An E5b-like satellite on one input: data code on I, pilot code on Q, short truncated codes.

    Times are processed samples on the front-end timeline, so a channel started after a reset
    whose release is `release` cycles into that timeline is aligned by aligned_start().
    """

    def __init__(self, fe_input, pilot_inits, data_inits, code_len, doppler_hz, epoch_sample, amplitude=1.0,
                 phase=0.0, pilot_secondary=None, data_secondary=None, data_bits=None, pilot_chips=None,
                 until=None, boc=False):
        self.fe_input = fe_input
        self.boc = boc
        self.pilot = e5b_code(*pilot_inits)
        self.data = e5b_code(*data_inits)
        self.code_len = code_len
        self.doppler = doppler_hz
        self.epoch_sample = epoch_sample
        self.amplitude = amplitude
        self.phase = phase
        self.rate = E5B_CHIP_RATE
        self.pilot_secondary = pilot_secondary
        self.data_secondary = data_secondary
        self.data_bits = data_bits
        self.pilot_chips = pilot_chips
        self.until = until

    def render(self, case):
        if self.pilot_chips is not None:
            pilot = np.array(self.pilot_chips, dtype=np.uint8)
        else:
            pilot = gold_code(E5B_TAPS_A, self.pilot[1], E5B_TAPS_B, self.pilot[3], E5B_STAGES, self.code_len)
        data = gold_code(E5B_TAPS_A, self.data[1], E5B_TAPS_B, self.data[3], E5B_STAGES, self.code_len)
        pilot_signs = data_signs = None
        if self.pilot_secondary:
            pilot_chips = np.array(self.pilot_secondary)
            pilot_signs = lambda epoch: 1.0 - 2.0 * pilot_chips[epoch % len(pilot_chips)]  # noqa: E731
        if self.data_secondary:
            data_chips = np.array(self.data_secondary)
            bits = np.array(self.data_bits or [0])
            data_signs = lambda epoch: ((1.0 - 2.0 * data_chips[epoch % len(data_chips)])  # noqa: E731
                                        * (1.0 - 2.0 * bits[(epoch // len(data_chips)) % len(bits)]))
        case.add_signal(self.fe_input, data, self.rate, self.epoch_sample, self.doppler, self.amplitude, self.phase,
                        quadrature_chips=pilot, epoch_signs=data_signs, quadrature_signs=pilot_signs,
                        until=self.until, boc=self.boc)

    def epoch_at(self, sample):
        return int(np.floor((sample - self.epoch_sample) * self.rate / self.code_len))

    def aligned_start(self, earliest, offset_samples=0):
        """First sample from `earliest` (channel's own count) at which the code is within a chip of an epoch.

        offset_samples is the front-end sample that is the channel's sample 0. Returns the start
        sample, its code fraction and its carrier phase word (pilot prompt turned onto I).
        """
        for start in range(earliest, earliest + 20000):
            chips = (start + offset_samples - self.epoch_sample) * self.rate
            within = chips % self.code_len
            if within < 1.0:
                frac = int(within * (1 << 32)) & 0xFFFFFFFF
                cycles = self.doppler * (start + offset_samples) / SAMPLE_RATE + self.phase / (2 * np.pi) + 0.25
                phase_word = int((cycles % 1.0) * (1 << 32)) & 0xFFFFFFFF
                return start, frac, phase_word
        raise ValueError("no aligned start found")

    def words(self, case, start, frac, phase_word, sec, doppler_error=0.0, profile=0, pilot_len=1, data_len=1,
              warm=0, cfg_extra=0):
        return case.channel_words(self.code_len, self.pilot, self.data, fe_input=self.fe_input, profile=profile,
                                  data_en=True, sec=sec, carr_rate=carrier_rate_word(self.doppler + doppler_error),
                                  code_rate=code_rate_word(self.rate), start_frac=frac, start_phase=phase_word,
                                  start_sample=start, pilot_len=pilot_len, data_len=data_len, warm=warm,
                                  cfg_extra=cfg_extra)


def tone(periods, amplitude, hz, phase=0.0, sweep_from=None, sweep_hz_per_sample=0.0):
    """A CW tone on the front-end timeline, optionally swept linearly from period sweep_from on.

    Returns the complex values and the frequency in every period.
    """
    n = np.arange(periods)
    frequency = np.full(periods, float(hz))
    if sweep_from is not None:
        frequency = np.where(n < sweep_from, hz, hz + sweep_hz_per_sample * (n - sweep_from))
    cycles = np.concatenate([[0.0], np.cumsum(frequency[:-1])]) / SAMPLE_RATE
    return amplitude * np.exp(1j * (2 * np.pi * cycles + phase)), frequency


# A code of all zeros: every chip correlates as +1, so the prompt measures a tone at the carrier rate
CONSTANT_CODE = (0, 0, 0, 0, 1, 1)


def tone_channel_words(case, fe_input, hz, start_sample, length, sec):
    """A channel whose prompt is the correlation of `length` samples from start_sample with a tone at hz."""
    return case.channel_words(length, CONSTANT_CODE, fe_input=fe_input, sec=sec, carr_rate=carrier_rate_word(hz),
                              code_rate=1 << 30, start_sample=start_sample)
def exact_doppler(doppler_hz):
    """The Doppler that a carrier rate word gives exactly, so an open-loop channel stays on the signal."""
    return carrier_rate_word(doppler_hz) * SAMPLE_RATE / (1 << 48)


class MonitoredComponent:
    """A component with a random code that the receiver does not know, sent with a satellite's open-service code.

    Its chips start on the satellite's code epochs, chip_ratio monitored chips to one open-service
    chip, with a square subcarrier of sc_half half periods per chip (cosine phased with cos). Each
    path is a dict with amplitude, phase (radians, against the satellite's carrier), delay (monitored
    chips) and optionally start and until (front-end periods), so a delayed or weaker copy is one
    more path on the same code. The carrier is the satellite's times carrier_ratio.
    """

    def __init__(self, satellite, chip_ratio, sc_half, cos=False, paths=(), seed=0, fe_input=None, carrier_ratio=1.0):
        self.satellite = satellite
        self.carrier_ratio = carrier_ratio
        self.chip_ratio = chip_ratio
        self.sc_half = sc_half
        self.cos = cos
        self.paths = list(paths)
        self.seed = seed
        self.fe_input = satellite.fe_input if fe_input is None else fe_input

    def render(self, case):
        sat = self.satellite
        periods = case.fe_periods
        n = np.arange(periods) + case.defs.FE_DELAY - sat.epoch_sample
        chips = n * sat.rate * self.chip_ratio
        length = int(np.ceil(np.abs(chips).max())) + 64
        bits = np.random.default_rng(self.seed).integers(0, 2, 2 * length)
        frequency = sat.doppler * self.carrier_ratio
        theta = 2 * np.pi * (frequency * (np.arange(periods) + case.defs.FE_DELAY) / SAMPLE_RATE) + sat.phase
        total = np.zeros(periods, np.complex128)
        for path in self.paths:
            x = chips - path.get("delay", 0.0)
            index = np.floor(x).astype(np.int64)
            within = x - index
            code = 1.0 - 2.0 * bits[index % len(bits)]
            sub = 1.0 - 2.0 * (np.floor(within * self.sc_half + (0.5 if self.cos else 0.0)).astype(np.int64) % 2)
            wave = path["amplitude"] * code * sub * np.exp(1j * (theta + path.get("phase", 0.0)))
            wave[:path.get("start", 0)] = 0
            if path.get("until") is not None:
                wave[path["until"]:] = 0
            total += wave
        case.add_waveform(self.fe_input, total)

    def carrier_cycles(self, sample, path=0):
        """Carrier phase of a path in cycles at a processed sample, as the monitor's NCO would show it."""
        sat = self.satellite
        frequency = sat.doppler * self.carrier_ratio
        return frequency * sample / SAMPLE_RATE + (sat.phase + self.paths[path].get("phase", 0.0)) / (2 * np.pi)
