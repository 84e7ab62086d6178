"""Adaptive notch, bit-accurate: two complex one-pole one-zero sections per input."""

from dataclasses import dataclass
import math

import numpy as np

from . import defs, regs

TABLE_SIZE = 1 << defs.NOTCH_TABLE_W
COEF_ONE = 1 << defs.NOTCH_COEF_FRAC
COS_TABLE = [round(COEF_ONE * math.cos(2 * math.pi * (k + 0.5) / TABLE_SIZE)) for k in range(TABLE_SIZE)]
SIN_TABLE = [round(COEF_ONE * math.sin(2 * math.pi * (k + 0.5) / TABLE_SIZE)) for k in range(TABLE_SIZE)]
STATE_MAX = (1 << (defs.NOTCH_STATE_W - 1)) - 1
STATE_MIN = -(1 << (defs.NOTCH_STATE_W - 1))
OUT_MAX = (1 << (defs.CS_W - 1)) - 1
OUT_MIN = -(1 << (defs.CS_W - 1))
FREQ_MASK = (1 << defs.NOTCH_FREQ_W) - 1
ROUND = 1 << (defs.NOTCH_COEF_FRAC - 1)


def coefficients(freq):
    """(c, s) of exp(j*2*pi*F/2^32) in units of 2^-14, from the table and a first-order correction."""
    index = (freq >> 24) & 0xFF
    offset = ((freq >> 12) & 0xFFF) - 2048
    delta = (offset * defs.NOTCH_TWO_PI + (1 << (defs.NOTCH_DELTA_SHIFT - 1))) >> defs.NOTCH_DELTA_SHIFT
    cos, sin = COS_TABLE[index], SIN_TABLE[index]
    return cos - ((sin * delta + ROUND) >> 14), sin + ((cos * delta + ROUND) >> 14)


def freq_word(hz):
    """Frequency register value for a frequency in Hz."""
    return int(round(hz / (450e6 / defs.CLK_PER_SAMPLE) * (1 << 32))) & FREQ_MASK


def freq_hz(word):
    word &= FREQ_MASK
    if word >> 31:
        word -= 1 << 32
    return word / (1 << 32) * (450e6 / defs.CLK_PER_SAMPLE)


def radius_of(ctrl):
    radius = (ctrl >> regs.NOTCH_RADIUS_LSB) & ((1 << defs.NOTCH_RADIUS_W) - 1)
    return min(max(radius, defs.NOTCH_RADIUS_MIN), defs.NOTCH_RADIUS_MAX)


def _sat(value, low, high):
    return low if value < low else high if value > high else value


@dataclass
class NotchWrite:
    """A write of one section's register that takes effect in that section's period `period`."""

    period: int
    section: int
    freq: bool
    value: int


class Section:
    """One section. Its input in period t is presented at its output in period t + 1."""

    def __init__(self):
        self.ctrl = 0
        self.vr = 0
        self.vi = 0
        self.freq = 0
        self.freq_next = 0

    def run(self, x_i, x_q, flag, count, writes=()):
        """Periods 0 .. count-1 on input x[t]. Returns the output by input period and the F[t] used."""
        xs_i = np.asarray(x_i, dtype=np.int64).tolist()
        xs_q = np.asarray(x_q, dtype=np.int64).tolist()
        flags = np.asarray(flag, dtype=bool).tolist()
        out_i = [0] * count
        out_q = [0] * count
        out_flag = [True] * count
        freqs = [0] * count
        writes = sorted(writes, key=lambda w: w.period)
        index = 0
        vr, vi, freq, freq_next, ctrl = self.vr, self.vi, self.freq, self.freq_next, self.ctrl
        for t in range(count):
            while index < len(writes) and writes[index].period <= t:
                write = writes[index]
                index += 1
                if write.freq:
                    freq = freq_next = write.value & FREQ_MASK
                else:
                    ctrl = write.value & regs.NOTCH_CTRL_MASK
            freqs[t] = freq
            enabled = ctrl >> regs.NOTCH_CTRL_EN & 1
            gradient = 0
            if not enabled:
                vr = vi = 0
                out_i[t], out_q[t], out_flag[t] = xs_i[t], xs_q[t], flags[t]
            else:
                c, s = coefficients(freq)
                wr = (c * vr - s * vi + ROUND) >> 14
                wi = (s * vr + c * vi + ROUND) >> 14
                if flags[t]:
                    vr, vi = _sat(wr, STATE_MIN, STATE_MAX), _sat(wi, STATE_MIN, STATE_MAX)
                else:
                    radius = radius_of(ctrl)
                    new_r = _sat((xs_i[t] << defs.NOTCH_STATE_FRAC) + wr - (wr >> radius), STATE_MIN, STATE_MAX)
                    new_i = _sat((xs_q[t] << defs.NOTCH_STATE_FRAC) + wi - (wi >> radius), STATE_MIN, STATE_MAX)
                    er, ei = new_r - wr, new_i - wi
                    vr, vi = new_r, new_i
                    rounded_i = _sat((er + 128) >> 8, OUT_MIN, OUT_MAX)
                    rounded_q = _sat((ei + 128) >> 8, OUT_MIN, OUT_MAX)
                    out_i[t], out_q[t], out_flag[t] = rounded_i, rounded_q, False
                    gradient = rounded_i * (wi >> defs.NOTCH_GRAD_SHIFT) - rounded_q * (wr >> defs.NOTCH_GRAD_SHIFT)
            step = (ctrl >> regs.NOTCH_STEP_LSB) & ((1 << defs.NOTCH_STEP_W) - 1)
            after = freq_next
            if gradient > 0:
                after = (freq_next - (1 << step)) & FREQ_MASK
            elif gradient < 0:
                after = (freq_next + (1 << step)) & FREQ_MASK
            freq, freq_next = freq_next, after
        self.vr, self.vi, self.freq, self.freq_next, self.ctrl = vr, vi, freq, freq_next, ctrl
        return (np.array(out_i, dtype=np.int64), np.array(out_q, dtype=np.int64), np.array(out_flag, dtype=bool),
                np.array(freqs, dtype=np.int64))


def notch_chain(x_i, x_q, flag, count, writes=(), built=True):
    """Both sections on the notch input x[t] (period t of section 0).

    Returns the output by period of presentation (correlator sample) and each section's F[t] by
    its own period. A build without notches, or two disabled sections, is a delay of two samples.
    """
    delay = defs.NOTCH_DELAY
    freqs = [np.zeros(count, dtype=np.int64) for _ in range(defs.NOTCH_SECTIONS)]
    section_writes = [[w for w in writes if w.section == s] for s in range(defs.NOTCH_SECTIONS)]
    if not built or not any(any(not w.freq and w.value >> regs.NOTCH_CTRL_EN & 1 for w in ws)
                            for ws in section_writes):
        out_i = np.zeros(count, dtype=np.int64)
        out_q = np.zeros(count, dtype=np.int64)
        out_flag = np.ones(count, dtype=bool)
        usable = max(0, min(count - delay, len(x_i)))
        out_i[delay:delay + usable] = x_i[:usable]
        out_q[delay:delay + usable] = x_q[:usable]
        out_flag[delay:delay + usable] = flag[:usable]
        if built:
            for s, ws in enumerate(section_writes):
                freqs[s] = _held_freqs(ws, count)
        return out_i, out_q, out_flag, freqs
    stage_i, stage_q, stage_flag = np.asarray(x_i), np.asarray(x_q), np.asarray(flag)
    for s in range(defs.NOTCH_SECTIONS):
        result_i, result_q, result_flag, freqs[s] = Section().run(stage_i, stage_q, stage_flag, count,
                                                                  section_writes[s])
        stage_i = np.concatenate([[0], result_i[:-1]])
        stage_q = np.concatenate([[0], result_q[:-1]])
        stage_flag = np.concatenate([[True], result_flag[:-1]])
    return stage_i, stage_q, stage_flag, freqs


def _held_freqs(writes, count):
    """F[t] of a section that never adapts: the written values from their periods on."""
    freqs = np.zeros(count, dtype=np.int64)
    for write in sorted(writes, key=lambda w: w.period):
        if write.freq and write.period < count:
            freqs[max(write.period, 0):] = write.value & FREQ_MASK
    return freqs
