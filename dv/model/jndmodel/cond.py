"""Front-end sample files, the per-input conditioning (DC removal, mixer) and the chain to the correlators."""

from dataclasses import dataclass

import numpy as np

from . import defs
from .lo import COS, SIN

ACC_MASK = (1 << defs.DC_ACC_W) - 1


@dataclass
class FeInput:
    """One input's sample periods: kind ('N', 'M', 'D'), raw i and q (after a double, the second pair)."""

    kind: np.ndarray
    i: np.ndarray
    q: np.ndarray

    @property
    def blank(self):
        return self.kind == ord("M")

    def __len__(self):
        return len(self.kind)


def read_fe(path):
    fast = _read_plain_fe(path)
    if fast is not None:
        return fast
    kinds, values_i, values_q = [], [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind not in ("N", "M", "D") or len(parts) not in (3, 5):
                raise ValueError(f"{path}:{number}: bad sample line {line.strip()!r}")
            values = [int(v) for v in parts[1:]]
            if kind == "D":
                if len(values) != 4:
                    raise ValueError(f"{path}:{number}: double strobe needs two pairs")
                values = values[2:]
            for value in values[:2]:
                if not -8 <= value <= 7:
                    raise ValueError(f"{path}:{number}: sample {value} outside -8..7")
            kinds.append(ord(kind))
            values_i.append(0 if kind == "M" else values[0])
            values_q.append(0 if kind == "M" else values[1])
    return FeInput(np.array(kinds, dtype=np.uint8), np.array(values_i, dtype=np.int64),
                   np.array(values_q, dtype=np.int64))


def _read_plain_fe(path):
    """A file of only N and M lines, read in one go; None when it holds anything else."""
    with open(path) as handle:
        text = handle.read()
    if "D" in text:
        return None
    tokens = text.split()
    lines = text.count("\n") + (0 if text.endswith("\n") else 1)
    if "\n\n" in text or text.startswith("\n") or len(tokens) != 3 * lines:
        return None
    kinds = np.array(tokens[0::3])
    if not np.isin(kinds, ("N", "M")).all():
        return None
    try:
        values_i = np.array(tokens[1::3]).astype(np.int64)
        values_q = np.array(tokens[2::3]).astype(np.int64)
    except ValueError:
        return None
    if values_i.min(initial=0) < -8 or values_i.max(initial=0) > 7 or values_q.min(initial=0) < -8 \
            or values_q.max(initial=0) > 7:
        return None
    missing = kinds == "M"
    values_i[missing] = 0
    values_q[missing] = 0
    return FeInput(np.where(missing, ord("M"), ord("N")).astype(np.uint8), values_i, values_q)


def write_fe(path, fe, second=None):
    """Write an FeInput; `second` optionally gives the first pair of double strobes as (i, q) arrays."""
    with open(path, "w") as handle:
        for index in range(len(fe)):
            kind = chr(fe.kind[index])
            if kind == "M":
                handle.write("M 0 0\n")
            elif kind == "D":
                first_i = second[0][index] if second is not None else 0
                first_q = second[1][index] if second is not None else 0
                handle.write(f"D {first_i} {first_q} {fe.i[index]} {fe.q[index]}\n")
            else:
                handle.write(f"N {fe.i[index]} {fe.q[index]}\n")


@dataclass
class CondSetting:
    """Register values in force from sample period `start` on."""

    start: int
    ctrl: int = 0
    nco_rate: int = 0

    @property
    def dc_en(self):
        return self.ctrl & 1

    @property
    def mix_en(self):
        return (self.ctrl >> 1) & 1

    @property
    def dc_shift(self):
        return (self.ctrl >> 4) & 0xF


@dataclass
class CondState:
    acc_i: int = 0
    acc_q: int = 0
    theta: int = 0


def _wrap_acc(value):
    value &= ACC_MASK
    return value - (1 << defs.DC_ACC_W) if value >> (defs.DC_ACC_W - 1) else value


def condition(fe, settings=None, count=None):
    """Condition one input's sample periods.

    settings: list of CondSetting sorted by start (default: everything off).
    Returns (out_i, out_q, blank) indexed by sample period, before FE_DELAY.
    """
    count = len(fe) if count is None else count
    settings = sorted(settings or [CondSetting(0)], key=lambda s: s.start)
    if settings[0].start > 0:
        settings = [CondSetting(0)] + settings
    raw_i = np.zeros(count, dtype=np.int64)
    raw_q = np.zeros(count, dtype=np.int64)
    blank = np.ones(count, dtype=bool)
    usable = min(count, len(fe))
    raw_i[:usable] = fe.i[:usable]
    raw_q[:usable] = fe.q[:usable]
    blank[:usable] = fe.blank[:usable]
    raw_i[blank] = 0
    raw_q[blank] = 0
    out_i = np.zeros(count, dtype=np.int64)
    out_q = np.zeros(count, dtype=np.int64)
    state = CondState()
    for number, setting in enumerate(settings):
        lo = setting.start
        hi = settings[number + 1].start if number + 1 < len(settings) else count
        lo, hi = min(lo, count), min(hi, count)
        if hi <= lo:
            continue
        y_i, y_q = _dc(raw_i[lo:hi], raw_q[lo:hi], blank[lo:hi], setting, state)
        if setting.mix_en:
            steps = np.arange(hi - lo, dtype=np.uint64)
            theta = (np.uint64(state.theta) + np.uint64(setting.nco_rate & 0xFFFFFFFF) * steps) & np.uint64(0xFFFFFFFF)
            index = (theta >> np.uint64(27)).astype(np.int64)
            m_i = y_i * COS[index] + y_q * SIN[index]
            m_q = y_q * COS[index] - y_i * SIN[index]
            out_i[lo:hi] = (m_i + 16) >> 5
            out_q[lo:hi] = (m_q + 16) >> 5
            state.theta = (state.theta + (setting.nco_rate & 0xFFFFFFFF) * (hi - lo)) & 0xFFFFFFFF
        else:
            out_i[lo:hi] = y_i
            out_q[lo:hi] = y_q
    out_i[blank] = 0
    out_q[blank] = 0
    return out_i, out_q, blank


def _dc(x_i, x_q, blank, setting, state):
    if not setting.dc_en:
        state.acc_i = 0
        state.acc_q = 0
        return 2 * x_i, 2 * x_q
    shift = setting.dc_shift
    y_i = np.zeros(len(x_i), dtype=np.int64)
    y_q = np.zeros(len(x_q), dtype=np.int64)
    acc_i, acc_q = state.acc_i, state.acc_q
    xs_i = x_i.tolist()
    xs_q = x_q.tolist()
    blanks = blank.tolist()
    for index in range(len(xs_i)):
        if blanks[index]:
            continue
        value_i = 2 * xs_i[index] - (acc_i >> shift)
        value_q = 2 * xs_q[index] - (acc_q >> shift)
        acc_i = _wrap_acc(acc_i + value_i)
        acc_q = _wrap_acc(acc_q + value_q)
        y_i[index] = min(max(value_i, -32), 31)
        y_q[index] = min(max(value_q, -32), 31)
    state.acc_i, state.acc_q = acc_i, acc_q
    return y_i, y_q


@dataclass
class ChainTrace:
    """What the host can read of one input's blanker and notch, period by period."""

    blanker: object = None
    notch_freqs: list = None


def front_chain(conditioned, count, blanker_writes=(), notch_writes=(), notch_built=True, exact=True):
    """Blanker and notch after the conditioning of one input.

    conditioned: (out_i, out_q, blank) by strobe period. Writes carry the period of the unit
    they act in. Returns (i, q, blank) by correlator sample and the ChainTrace.
    """
    from .blanker import Blanker
    from .notch import notch_chain

    out_i, out_q, flag = conditioned
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    x_flag = np.ones(count, dtype=bool)
    usable = max(0, min(count - defs.COND_DELAY, len(out_i)))
    x_i[defs.COND_DELAY:defs.COND_DELAY + usable] = out_i[:usable]
    x_q[defs.COND_DELAY:defs.COND_DELAY + usable] = out_q[:usable]
    x_flag[defs.COND_DELAY:defs.COND_DELAY + usable] = flag[:usable]
    y_i, y_q, y_flag, blanker_trace = Blanker(exact).run(x_i, x_q, x_flag, count, blanker_writes)
    n_i, n_q, n_flag, freqs = notch_chain(y_i, y_q, y_flag, count, notch_writes, notch_built)
    return (n_i, n_q, n_flag), ChainTrace(blanker_trace, freqs)


@dataclass
class CondSamples:
    """Conditioned samples of the six inputs indexed by correlator sample n (FE_DELAY applied)."""

    i: np.ndarray
    q: np.ndarray
    blank: np.ndarray

    @property
    def count(self):
        return self.i.shape[1]

    @classmethod
    def from_conditioned(cls, per_input, count):
        """per_input: list of up to six (out_i, out_q, blank) by sample period."""
        i = np.zeros((defs.MAX_INPUTS, count), dtype=np.int64)
        q = np.zeros((defs.MAX_INPUTS, count), dtype=np.int64)
        blank = np.ones((defs.MAX_INPUTS, count), dtype=bool)
        delay = defs.FE_DELAY
        for k, (out_i, out_q, flag) in enumerate(per_input):
            usable = max(0, min(count - delay, len(out_i)))
            i[k, delay:delay + usable] = out_i[:usable]
            q[k, delay:delay + usable] = out_q[:usable]
            blank[k, delay:delay + usable] = flag[:usable]
        return cls(i, q, blank)

    @classmethod
    def from_chain(cls, per_input):
        """per_input: list of six (i, q, blank) by correlator sample, from front_chain."""
        return cls(np.stack([np.asarray(c[0], dtype=np.int64) for c in per_input]),
                   np.stack([np.asarray(c[1], dtype=np.int64) for c in per_input]),
                   np.stack([np.asarray(c[2], dtype=bool) for c in per_input]))

    @classmethod
    def from_fe(cls, fes, count, settings=None):
        settings = settings or [None] * len(fes)
        return cls.from_conditioned([condition(fe, s, count) for fe, s in zip(fes, settings)], count)


def strobe_seen_before(fe, period):
    """True when the input delivered a strobe in a sample period before `period`."""
    limit = min(period, len(fe))
    return bool(np.any(fe.kind[:limit] != ord("M")))
