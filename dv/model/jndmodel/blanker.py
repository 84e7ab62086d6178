"""Pulse blanker, bit-accurate and in floating point, DME pulse pairs and the prompt SNR estimator."""

from dataclasses import dataclass, field
import math

import numpy as np

from . import defs, regs
from .siggen import SAMPLE_RATE

DME_PULSE_WIDTH = 3.5e-6
DME_PAIR_SPACING = 12e-6

COUNT_MAX = (1 << defs.BLANK_TOTAL_W) - 1
FLOOR_MASK = (1 << defs.BLANK_FLOOR_W) - 1


def dme_pairs(count, peak_power, duty, seed=0, offset_hz=0.0, start=0):
    """X-mode DME pulse pairs: Gaussian pulses of 3.5 us half-amplitude width, 12 us apart.

    peak_power: peak pulse power (same units as the noise power per complex sample).
    duty: fraction of time covered by pulses, counting 3.5 us per pulse.
    """
    rng = np.random.default_rng(seed)
    rate = duty / (2 * DME_PULSE_WIDTH)
    duration = count / SAMPLE_RATE
    pairs = rng.poisson(rate * duration)
    times = np.sort(rng.uniform(0, duration, pairs))
    t = (np.arange(start, start + count)) / SAMPLE_RATE
    envelope = np.zeros(count)
    sigma = DME_PULSE_WIDTH / (2 * math.sqrt(2 * math.log(2)))
    span = int(4 * sigma * SAMPLE_RATE) + 1
    for at in times:
        for centre in (at, at + DME_PAIR_SPACING):
            index = int(centre * SAMPLE_RATE)
            lo, hi = max(index - span, 0), min(index + span, count)
            if lo < hi:
                envelope[lo:hi] += np.exp(-0.5 * ((t[lo:hi] - start / SAMPLE_RATE - centre) / sigma) ** 2)
    phase = 2 * math.pi * offset_hz * t + rng.uniform(0, 2 * math.pi)
    return math.sqrt(peak_power) * envelope * np.exp(1j * phase)


@dataclass
class BlankerWrite:
    """A register write that takes effect before step 1 of blanker period `period`."""

    period: int
    offset: int
    value: int


def duty_window_length(window):
    if not defs.DUTY_WINDOW_MIN <= window <= defs.DUTY_WINDOW_MAX:
        window = defs.DUTY_WINDOW_MAX
    return 1 << window


@dataclass
class BlankerTrace:
    """The blanker's readable state at the end of every period, and its events."""

    floor: np.ndarray
    count: np.ndarray
    training: np.ndarray
    duty: np.ndarray
    duty_seq: np.ndarray
    saturation_events: list = field(default_factory=list)
    crossings: int = 0


class Blanker:
    """One input's blanker, period by period as the interface specification states it.

    exact=False keeps the floor estimate in floating point (S - S/2^k instead of
    S - (S >> k)), which is the reference for the blanked prompt SNR. Everything else
    follows the same steps.
    """

    def __init__(self, exact=True):
        self.exact = exact
        self.ctrl = 0
        self.threshold = 0
        self.pre = 0
        self.post = 0
        self.floor = 0 if exact else 0.0
        self.count = 0
        self.post_left = 0
        self.train_left = 0
        self.duty_count = 0
        self.duty_reg = 0
        self.duty_seq = 0
        self.window_start = 0
        self.window_length = duty_window_length(0)

    def _write(self, write, period):
        value = write.value & 0xFFFFFFFF
        if write.offset == regs.BLANK_CTRL:
            self.ctrl = value & regs.BLANK_CTRL_MASK
            shift = (value >> regs.BLANK_SHIFT_LSB) & ((1 << defs.BLANK_SHIFT_W) - 1)
            if value >> regs.BLANK_TRAIN & 1:
                self.train_left = (1 << defs.BLANK_TRAIN_SHIFT) << shift
            self.window_start = period
            self.window_length = duty_window_length((value >> regs.BLANK_WINDOW_LSB) & 0x1F)
            self.duty_count = 0
        elif write.offset == regs.BLANK_THRESHOLD:
            self.threshold = value & regs.BLANK_THRESHOLD_MASK
        elif write.offset == regs.BLANK_GUARD:
            self.pre = (value >> regs.BLANK_PRE_LSB) & defs.BLANK_PRE_MAX
            self.post = (value >> regs.BLANK_POST_LSB) & defs.BLANK_POST_MAX
        elif write.offset == regs.BLANK_FLOOR:
            self.floor = value & FLOOR_MASK if self.exact else float(value & FLOOR_MASK)
        elif write.offset == regs.BLANK_COUNT:
            self.count = value

    def run(self, x_i, x_q, flag, count, writes=()):
        """Blanker periods 0 .. count-1 from reset on its input x[t] (arrays indexed by period t).

        Returns (y_i, y_q, y_flag, trace), the sample presented to the notch in each period.
        """
        delay = defs.BLANK_DELAY
        x_i = np.asarray(x_i, dtype=np.int64)
        x_q = np.asarray(x_q, dtype=np.int64)
        flag = np.asarray(flag, dtype=bool)
        power = (x_i * x_i + x_q * x_q).tolist()
        upstream = flag.tolist()
        marks = bytearray(count + 1)
        writes = sorted(writes, key=lambda w: w.period)
        write_index = 0
        floor_trace = np.zeros(count, dtype=np.float64 if not self.exact else np.int64)
        count_trace = np.zeros(count, dtype=np.int64)
        train_trace = np.zeros(count, dtype=bool)
        duty_trace = np.zeros(count, dtype=np.int64)
        seq_trace = np.zeros(count, dtype=np.int64)
        out_flag = np.ones(count, dtype=bool)
        events = []
        crossings = 0
        exact = self.exact
        for t in range(count):
            while write_index < len(writes) and writes[write_index].period <= t:
                self._write(writes[write_index], t)
                write_index += 1
            enabled = self.ctrl >> regs.BLANK_EN & 1
            shift = (self.ctrl >> regs.BLANK_SHIFT_LSB) & ((1 << defs.BLANK_SHIFT_W) - 1)

            # detection and marking
            crossed = (enabled and self.train_left == 0 and t < len(power) and not upstream[t]
                       and (power[t] << (shift + defs.BLANK_THRESHOLD_FRAC)) > self.threshold * self.floor)
            if crossed:
                crossings += 1
                lo = max(t - self.pre, 0)
                marks[lo:t + 1] = b"\x01" * (t + 1 - lo)
                self.post_left = self.post
            else:
                if self.post_left:
                    marks[t] = 1
                if self.post_left:
                    self.post_left -= 1

            # presented sample and counting
            j = t - delay
            if j >= 0:
                own = marks[j]
                blanked = own or (upstream[j] if j < len(upstream) else True)
                out_flag[t] = blanked
                if own:
                    if self.count < COUNT_MAX:
                        self.count += 1
                        if self.count == COUNT_MAX:
                            events.append(t)
                    self.duty_count += 1
                if enabled and not blanked:
                    if exact:
                        self.floor = self.floor - (self.floor >> shift) + power[j]
                    else:
                        self.floor = self.floor - self.floor / (1 << shift) + power[j]
            if self.train_left:
                self.train_left -= 1

            # duty window
            if t == self.window_start + self.window_length - 1:
                self.duty_reg = self.duty_count
                self.duty_seq = (self.duty_seq + 1) & 0xFFFFFFFF
                self.duty_count = 0
                self.window_start = t + 1

            floor_trace[t] = self.floor
            count_trace[t] = self.count
            train_trace[t] = self.train_left != 0
            duty_trace[t] = self.duty_reg
            seq_trace[t] = self.duty_seq
        y_i = np.zeros(count, dtype=np.int64)
        y_q = np.zeros(count, dtype=np.int64)
        usable = max(0, min(count - delay, len(x_i)))
        y_i[delay:delay + usable] = x_i[:usable]
        y_q[delay:delay + usable] = x_q[:usable]
        y_i[out_flag] = 0
        y_q[out_flag] = 0
        trace = BlankerTrace(floor_trace, count_trace, train_trace, duty_trace, seq_trace, events, crossings)
        return y_i, y_q, out_flag, trace


def prompt_snr_db(prompts):
    """Coherent prompt SNR in dB from complex prompt values: in-phase power over the quadrature variance."""
    prompts = np.asarray(prompts, dtype=np.complex128)
    rotation = np.exp(-1j * np.angle(prompts.mean()))
    aligned = prompts * rotation
    return 10 * math.log10(aligned.real.mean() ** 2 / aligned.imag.var())


def pooled_snr_db(prompt_sets):
    """Prompt SNR pooled over channels that see equal signal power, with its spread.

    Each channel's prompts are turned by the angle of their mean. The estimate is the mean
    in-phase power of the channel means over the mean quadrature variance, in dB. The spread is
    the standard deviation of the per-channel figures, and the standard error of the pooled
    figure is that over the square root of the channel count.
    Returns (pooled dB, per-channel dB list, standard error in dB).
    """
    signal = []
    noise = []
    per_channel = []
    for prompts in prompt_sets:
        prompts = np.asarray(prompts, dtype=np.complex128)
        aligned = prompts * np.exp(-1j * np.angle(prompts.mean()))
        signal.append(aligned.real.mean() ** 2)
        noise.append(aligned.imag.var())
        per_channel.append(10 * math.log10(signal[-1] / noise[-1]))
    pooled = 10 * math.log10(np.mean(signal) / np.mean(noise))
    spread = float(np.std(per_channel, ddof=1)) if len(per_channel) > 1 else float("nan")
    return pooled, per_channel, spread / math.sqrt(len(per_channel))
