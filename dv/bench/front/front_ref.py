"""Sample-level references of the pulse blanker and the adaptive notch, written from the interface specification."""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from jndmodel import defs, regs  # noqa: E402

COUNT_MAX = (1 << defs.BLANK_TOTAL_W) - 1
DELAY = defs.BLANK_DELAY


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Blanker:
    """One blanker from reset. Writes are (period, offset, value) with period = m + 2.

    run_max=None leaves out the recovery rule, for cases that show the rule is needed.
    """

    def __init__(self, run_max=defs.BLANK_RUN_MAX):
        self.run_max = run_max
        self.floor = 0
        self.post = 0
        self.train = 0
        self.count = 0
        self.duty_count = 0
        self.duty_last = 0
        self.duty_seq = 0
        self.window_pos = 0
        self.excess = 0
        self.enable = 0
        self.shift = 0
        self.window = 24
        self.threshold = 0
        self.pre_guard = 0
        self.post_guard = 0
        self.samples = []  # (i, q, upstream flag) per period since reset
        self.own = []
        self.events = []

    def write(self, offset, value):
        if offset == regs.BLANK_CTRL:
            rising = value >> regs.BLANK_EN & 1 and not self.enable
            self.enable = value >> regs.BLANK_EN & 1
            self.shift = (value >> regs.BLANK_SHIFT_LSB) & 0xF
            window = (value >> regs.BLANK_WINDOW_LSB) & 0x1F
            self.window = window if defs.DUTY_WINDOW_MIN <= window <= defs.DUTY_WINDOW_MAX else 24
            # an enable from clear trains as TRAIN does, once
            if value >> regs.BLANK_TRAIN & 1 or rising:
                self.train = 4 << self.shift
            self.window_pos = 0
            self.duty_count = 0
        elif offset == regs.BLANK_THRESHOLD:
            self.threshold = value & 0x3FF
        elif offset == regs.BLANK_GUARD:
            self.pre_guard = value & 0x7F
            self.post_guard = (value >> 16) & 0xFF
        elif offset == regs.BLANK_FLOOR:
            self.floor = value & regs.BLANK_FLOOR_MASK
        elif offset == regs.BLANK_COUNT:
            self.count = value & COUNT_MAX

    def period(self, t, sample, writes=()):
        """Runs period t with input sample (i, q, flag); returns the presented (i, q, flag)."""
        for offset, value in writes:
            self.write(offset, value)
        i, q, flag = sample
        self.samples.append((i, q, flag))
        self.own.append(False)
        j = t - DELAY
        if j >= 0:
            yi, yq, yu = self.samples[j]
            yo = self.own[j]
        else:
            yi, yq, yu, yo = 0, 0, True, False
        out_flag = yu or yo
        presented = (0, 0, True) if out_flag else (yi, yq, False)

        # Detection and marking
        power = i * i + q * q
        detect = self.enable and self.train == 0 and not flag and (
            (power << (self.shift + 4)) > self.threshold * self.floor)
        if detect:
            for back in range(max(t - self.pre_guard, 0), t + 1):
                self.own[back] = True
            self.post = self.post_guard
        else:
            self.own[t] = self.post != 0
            if self.post:
                self.post -= 1

        # Counting, duty window, estimate, excess and training
        if yo:
            if self.count == COUNT_MAX - 1:
                self.events.append(t)
            self.count = min(self.count + 1, COUNT_MAX)
        mask = (1 << self.window) - 1
        if self.window_pos == mask:
            self.duty_last = self.duty_count + yo
            self.duty_count = 0
            self.window_pos = 0
            self.duty_seq = (self.duty_seq + 1) & 0xFFFFFFFF
        else:
            self.duty_count += yo
            self.window_pos += 1
        recovering = self.run_max is not None and self.excess == self.run_max
        if self.enable and not yu and (not yo or recovering):
            self.floor = self.floor - (self.floor >> self.shift) + yi * yi + yq * yq
        if yo:
            self.excess = min(self.excess + 1, self.run_max or 0)
        elif not yu:
            self.excess = max(self.excess - 1, 0)
        if self.train:
            self.train -= 1
        return presented

    def blanking(self, t):
        """True while a window is open: a post-guard runs or a marked sample is still in the line."""
        return self.post != 0 or any(self.own[max(t - DELAY, 0):])

    def live(self):
        return {regs.BLANK_FLOOR: self.floor, regs.BLANK_COUNT: self.count, regs.BLANK_DUTY: self.duty_last,
                regs.BLANK_DUTY_SEQ: self.duty_seq, regs.BLANK_STATUS: int(self.train != 0)}


def quarter(index):
    return round(16384 * math.cos(2 * math.pi * (index + 0.5) / 256))


COS = [round(16384 * math.cos(2 * math.pi * (k + 0.5) / 256)) for k in range(256)]
SIN = [round(16384 * math.sin(2 * math.pi * (k + 0.5) / 256)) for k in range(256)]


def coefficients(freq):
    k = (freq >> 24) & 0xFF
    d = ((freq >> 12) & 0xFFF) - 2048
    delta = (d * defs.NOTCH_TWO_PI + (1 << 18)) >> 19
    c = COS[k] - ((SIN[k] * delta + (1 << 13)) >> 14)
    s = SIN[k] + ((COS[k] * delta + (1 << 13)) >> 14)
    return c, s


class NotchSection:
    """One section from reset. F[t] is kept in self.freq, indexed by sample."""

    def __init__(self):
        self.vr = 0
        self.vi = 0
        self.freq = {0: 0, 1: 0}
        self.hold = set()
        self.enable = 0
        self.radius = 2
        self.step = 0

    def write_ctrl(self, value):
        self.enable = value & 1
        self.radius = min(max((value >> regs.NOTCH_RADIUS_LSB) & 0xF, 2), 8)
        self.step = (value >> regs.NOTCH_STEP_LSB) & 0x1F

    def period(self, t, sample, ctrl=None, freq_write=None):
        """ctrl applies in this period; freq_write is a value answered in period t - 2."""
        if ctrl is not None:
            self.write_ctrl(ctrl)
        i, q, flag = sample
        c, s = coefficients(self.freq[t])
        wr = (c * self.vr - s * self.vi + (1 << 13)) >> 14
        wi = (s * self.vr + c * self.vi + (1 << 13)) >> 14
        sign = 0
        if not self.enable:
            out = (i, q, flag)
            self.vr = self.vi = 0
        elif flag:
            out = (0, 0, True)
            self.vr, self.vi = saturate(wr, 24), saturate(wi, 24)
        else:
            nr = saturate((i << 8) + wr - (wr >> self.radius), 24)
            ni = saturate((q << 8) + wi - (wi >> self.radius), 24)
            er, ei = nr - wr, ni - wi
            self.vr, self.vi = nr, ni
            outr = saturate((er + 128) >> 8, 6)
            outi = saturate((ei + 128) >> 8, 6)
            out = (outr, outi, False)
            g = outr * (wi >> 8) - outi * (wr >> 8)
            sign = (g > 0) - (g < 0)
        following = self.freq[t + 1]
        if t + 2 in self.hold:
            self.freq[t + 2] = following
        else:
            self.freq[t + 2] = (following - (sign << self.step)) & 0xFFFFFFFF
        if freq_write is not None:
            # F[m + 2] = F[m + 3] = W for a write answered in period m
            self.freq[t + 2] = freq_write & 0xFFFFFFFF
            self.hold.add(t + 3)
        self.freq.pop(t - 4, None)
        return out


class Notch:
    """Two sections in cascade. Section 1 takes section 0's output one period later."""

    def __init__(self):
        self.sections = [NotchSection(), NotchSection()]
        self.between = (0, 0, True)
        self.ctrl_read = [0, 0]

    def period(self, t, sample, ctrls=(None, None), freq_writes=(None, None)):
        first = self.sections[0].period(t, sample, ctrls[0], freq_writes[0])
        out = self.sections[1].period(t, self.between, ctrls[1], freq_writes[1])
        self.between = first
        return out

    def freqs(self, t):
        return [[section.freq.get(t + back) for back in (0, 1, 2)] for section in self.sections]
