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
RUN_MAX = defs.BLANK_RUN_MAX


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
    excess: np.ndarray = None


class Blanker:
    """One input's blanker, period by period as the interface specification states it.

    exact=False keeps the floor estimate in floating point (S - S/2^k instead of
    S - (S >> k)), which is the reference for the blanked prompt SNR. Everything else
    follows the same steps, the recovery through the excess count included.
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
        self.excess = 0
        self.duty_count = 0
        self.duty_reg = 0
        self.duty_seq = 0
        self.window_start = 0
        self.window_length = duty_window_length(0)

    def _write(self, write, period):
        value = write.value & 0xFFFFFFFF
        if write.offset == regs.BLANK_CTRL:
            # setting EN from clear trains as TRAIN does, and both together train once
            rising = value >> regs.BLANK_EN & 1 and not self.ctrl >> regs.BLANK_EN & 1
            self.ctrl = value & regs.BLANK_CTRL_MASK
            shift = (value >> regs.BLANK_SHIFT_LSB) & ((1 << defs.BLANK_SHIFT_W) - 1)
            if value >> regs.BLANK_TRAIN & 1 or rising:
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

    def _run_disabled(self, x_i, x_q, flag, count, writes):
        """A blanker that is never enabled: a delay, with the state changed only by writes and windows."""
        floor = np.zeros(count, dtype=np.int64 if self.exact else np.float64)
        total = np.zeros(count, dtype=np.int64)
        duty = np.zeros(count, dtype=np.int64)
        duty_seq = np.zeros(count, dtype=np.int64)
        writes = sorted(writes, key=lambda w: w.period)
        index = 0
        t = 0
        while t < count:
            while index < len(writes) and writes[index].period <= t:
                self._write(writes[index], t)
                index += 1
            window_end = self.window_start + self.window_length - 1
            following = writes[index].period if index < len(writes) else count
            stop = min(window_end + 1, following, count)
            floor[t:stop] = self.floor
            total[t:stop] = self.count
            duty[t:stop] = self.duty_reg
            duty_seq[t:stop] = self.duty_seq
            if stop == window_end + 1:
                # the window ends in period window_end with nothing counted
                self.duty_reg = 0
                self.duty_seq = (self.duty_seq + 1) & 0xFFFFFFFF
                self.window_start = window_end + 1
                duty[window_end] = 0
                duty_seq[window_end] = self.duty_seq
            t = stop
        y_i, y_q, y_flag = _delayed(x_i, x_q, flag, count)
        # nothing is ever marked, so the excess count stays at its reset value
        return y_i, y_q, y_flag, BlankerTrace(floor, total, np.zeros(count, dtype=bool), duty, duty_seq,
                                              excess=np.zeros(count, dtype=np.int64))

    def run(self, x_i, x_q, flag, count, writes=()):
        """Blanker periods 0 .. count-1 from reset on its input x[t] (arrays indexed by period t).

        Returns (y_i, y_q, y_flag, trace), the sample presented to the notch in each period.
        """
        delay = defs.BLANK_DELAY
        x_i = np.asarray(x_i, dtype=np.int64)
        x_q = np.asarray(x_q, dtype=np.int64)
        flag = np.asarray(flag, dtype=bool)
        active = (1 << regs.BLANK_EN) | (1 << regs.BLANK_TRAIN)
        if not any(w.offset == regs.BLANK_CTRL and w.value & active for w in writes) \
                and not self.ctrl >> regs.BLANK_EN & 1 and not self.train_left:
            return self._run_disabled(x_i, x_q, flag, count, writes)
        # pad so that every period has an input, blanked past the end of the samples
        length = max(count, len(x_i))
        power = np.zeros(length, dtype=np.int64)
        power[:len(x_i)] = x_i * x_i + x_q * x_q
        upstream = np.ones(length, dtype=bool)
        upstream[:len(flag)] = flag
        power = power.tolist()
        upstream = upstream.tolist()
        marks = bytearray(count + 1)
        writes = sorted(writes, key=lambda w: w.period)
        floor_trace, count_trace, train_trace, duty_trace, seq_trace, out_flag = [], [], [], [], [], []
        excess_trace = []
        events = []
        crossings = 0
        exact = self.exact
        limit = defs.BLANK_THRESHOLD_FRAC
        bounds = sorted({min(max(w.period, 0), count) for w in writes} | {0, count})
        write_index = 0
        for lo_period, hi_period in zip(bounds[:-1], bounds[1:]):
            while write_index < len(writes) and writes[write_index].period <= lo_period:
                self._write(writes[write_index], lo_period)
                write_index += 1
            enabled = self.ctrl >> regs.BLANK_EN & 1
            shift = (self.ctrl >> regs.BLANK_SHIFT_LSB) & ((1 << defs.BLANK_SHIFT_W) - 1)
            scale = 1 << (shift + limit)
            divisor = 1 << shift
            threshold, pre, post = self.threshold, self.pre, self.post
            floor, total, post_left, train_left = self.floor, self.count, self.post_left, self.train_left
            excess = self.excess
            duty_count, duty_reg, duty_seq = self.duty_count, self.duty_reg, self.duty_seq
            window_end = self.window_start + self.window_length - 1
            window_length = self.window_length
            for t in range(lo_period, hi_period):
                # detection and marking
                if enabled and not train_left and not upstream[t] and power[t] * scale > threshold * floor:
                    crossings += 1
                    first = t - pre if t >= pre else 0
                    marks[first:t + 1] = b"\x01" * (t + 1 - first)
                    post_left = post
                elif post_left:
                    marks[t] = 1
                    post_left -= 1

                # presented sample and counting
                j = t - delay
                if j >= 0:
                    own = marks[j]
                    missing = upstream[j]
                    blanked = own or missing
                    if own:
                        if total < COUNT_MAX:
                            total += 1
                            if total == COUNT_MAX:
                                events.append(t)
                        duty_count += 1

                    # estimate, from own-marked samples too once the excess count is full
                    if enabled and not missing and (not own or excess == RUN_MAX):
                        if exact:
                            floor = floor - (floor >> shift) + power[j]
                        else:
                            floor = floor - floor / divisor + power[j]

                    # excess count
                    if own:
                        if excess < RUN_MAX:
                            excess += 1
                    elif not missing and excess:
                        excess -= 1
                else:
                    blanked = True
                if train_left:
                    train_left -= 1

                # duty window
                if t == window_end:
                    duty_reg = duty_count
                    duty_seq = (duty_seq + 1) & 0xFFFFFFFF
                    duty_count = 0
                    window_end = t + window_length

                out_flag.append(blanked)
                floor_trace.append(floor)
                count_trace.append(total)
                train_trace.append(train_left != 0)
                duty_trace.append(duty_reg)
                seq_trace.append(duty_seq)
                excess_trace.append(excess)
            self.floor, self.count, self.post_left, self.train_left = floor, total, post_left, train_left
            self.excess = excess
            self.duty_count, self.duty_reg, self.duty_seq = duty_count, duty_reg, duty_seq
            self.window_start = window_end - window_length + 1
        out_flag = np.array(out_flag, dtype=bool)
        y_i = np.zeros(count, dtype=np.int64)
        y_q = np.zeros(count, dtype=np.int64)
        usable = max(0, min(count - delay, len(x_i)))
        y_i[delay:delay + usable] = x_i[:usable]
        y_q[delay:delay + usable] = x_q[:usable]
        y_i[out_flag] = 0
        y_q[out_flag] = 0
        trace = BlankerTrace(np.array(floor_trace, dtype=np.int64 if exact else np.float64),
                             np.array(count_trace, dtype=np.int64), np.array(train_trace, dtype=bool),
                             np.array(duty_trace, dtype=np.int64), np.array(seq_trace, dtype=np.int64), events,
                             crossings, np.array(excess_trace, dtype=np.int64))
        return y_i, y_q, out_flag, trace


def prompt_snr_db(prompts):
    """Coherent prompt SNR in dB from complex prompt values: in-phase power over the quadrature variance."""
    prompts = np.asarray(prompts, dtype=np.complex128)
    rotation = np.exp(-1j * np.angle(prompts.mean()))
    aligned = prompts * rotation
    return 10 * math.log10(aligned.real.mean() ** 2 / aligned.imag.var())


def _delayed(x_i, x_q, flag, count):
    y_i = np.zeros(count, dtype=np.int64)
    y_q = np.zeros(count, dtype=np.int64)
    y_flag = np.ones(count, dtype=bool)
    delay = defs.BLANK_DELAY
    usable = max(0, min(count - delay, len(x_i)))
    y_flag[delay:delay + usable] = flag[:usable]
    y_i[delay:delay + usable] = np.where(flag[:usable], 0, x_i[:usable])
    y_q[delay:delay + usable] = np.where(flag[:usable], 0, x_q[:usable])
    return y_i, y_q, y_flag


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
