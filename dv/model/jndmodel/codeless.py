"""Codeless monitor: aiding tap, derived timing, 21 squaring delays, codeless PLL and SLL, flags and records.

The monitor runs on the sample grid from the aiding channel's tap (engine.TapRecord), the
conditioned samples and the monitor's register writes. Between two events (a run start or
abort, an integration end, an update apply, a break) the loop corrections are constant, so
the delays of that stretch are computed with NumPy and fall back to a sample-by-sample loop
only where a chip sum or an integration sum could reach its limit.

Use::

    monitor = Monitor(samples, taps, writes, lock_losses, end)
    result = monitor.run()
    result.records      # MonitorRecord list (.words() gives the 26 entries as 52 words)
"""

from dataclasses import dataclass, field

import numpy as np

from . import defs, regs
from .lo import COS, SIN
from .loop import clamp, cordic

MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
DELAYS = defs.MON_DELAYS
PROMPT = defs.MON_PROMPT
CHIP_MAX = (1 << (defs.MON_CHIP_ACC_W - 1)) - 1
CHIP_MIN = -(1 << (defs.MON_CHIP_ACC_W - 1))
SUM_MAX = (1 << (defs.MON_SUM_W - 1)) - 1
SUM_MIN = -(1 << (defs.MON_SUM_W - 1))
SQ_MAX = defs.MON_SQ_IN_MAX
COUNT_MAX = (1 << defs.MON_CHIP_COUNT_W) - 1
SEQ_MASK = (1 << defs.MON_SEQ_W) - 1

# Register offsets in the window and the bits that each keeps
RUN_OFFSETS = (regs.MON_CTRL, regs.MON_AID, regs.MON_CHIP_RATIO, regs.MON_CARR_RATIO, regs.MON_CODE_OFFSET,
               regs.MON_CARR_OFFSET, regs.MON_SPACING, regs.MON_SUBCARRIER)
LOOP_OFFSETS = (regs.MON_PLL_K1, regs.MON_PLL_K2, regs.MON_SLL_K1, regs.MON_SLL_TAP, regs.MON_PRES_THR,
                regs.MON_ASYM_THR, regs.MON_POWER_MIN, regs.MON_ALARM_MASK)
READ_ONLY = (regs.MON_STATUS, regs.MON_RECORD_COUNT, regs.MON_BREAK_COUNT, regs.MON_DROP_COUNT,
             regs.MON_REFUSED_COUNT)
MASKS = {
    regs.MON_CTRL: regs.MON_CTRL_MASK, regs.MON_AID: regs.MON_AID_MASK, regs.MON_CHIP_RATIO: 0xFFFF,
    regs.MON_CARR_RATIO: 0xFFFF, regs.MON_CODE_OFFSET: MASK32, regs.MON_CARR_OFFSET: MASK32,
    regs.MON_SPACING: MASK32, regs.MON_SUBCARRIER: regs.MON_SUBCARRIER_MASK, regs.MON_PLL_K1: regs.MON_GAIN_MASK,
    regs.MON_PLL_K2: regs.MON_GAIN_MASK, regs.MON_SLL_K1: regs.MON_GAIN_MASK, regs.MON_SLL_TAP: 0xF,
    regs.MON_PRES_THR: 0xFFFF, regs.MON_ASYM_THR: 0xFFFF, regs.MON_POWER_MIN: MASK32,
    regs.MON_ALARM_MASK: (1 << defs.MON_FLAGS_W) - 1,
}

# Cycles from the tick of n_end by which the update has been computed at the latest (the record bound)
COMPUTE_SAMPLES = defs.MON_RECORD_BOUND // defs.CLK_PER_SAMPLE


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gain(error, word):
    """g(e, K, S) of a gain register."""
    k = wrap(word >> regs.MON_GAIN_K_LSB, defs.MON_GAIN_W)
    s = (word >> regs.MON_GAIN_S_LSB) & ((1 << defs.MON_GAIN_SHIFT_W) - 1)
    return (error * k) << s


def magnitude_code(value):
    """A(x): x for x >= 0, -x - 1 otherwise."""
    return value if value >= 0 else -value - 1


def merge(old, data, strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask & MASK32) | (data & mask)


@dataclass
class Write:
    """A write to the monitor window answered while the sample count read m (the monitor's answer cycle)."""

    m: int
    offset: int
    data: int
    strb: int = 0xF

    @property
    def effect(self):
        return self.m + 2


WINDOW_SIZE = 0x100


def aid_refused(data, num_inputs):
    """True for a MON_AID value that selects its own input, one that the build does not have."""
    own = data >> regs.MON_AID_OWN_INPUT & 1
    return bool(own) and (data >> regs.MON_AID_INPUT_LSB & ((1 << defs.INPUT_SEL_W) - 1)) >= num_inputs


def monitor_writes(accesses, present=True, num_inputs=defs.MAX_INPUTS):
    """The monitor's writes of a reset segment from the host log, the channels that may aid it, and
    the answers in the window that disagree with the register map (every access answers SLVERR
    in a build without the monitor). A MON_AID write that selects an absent input is refused and
    counted in MON_REFUSED_COUNT, whose reads are judged here."""
    writes = []
    aiding = {0}
    problems = []
    refused = 0
    for access in accesses:
        offset = access.addr - regs.CODELESS_WINDOW
        if not 0 <= offset < WINDOW_SIZE or access.resp == "LOST":
            continue
        write = access.cmd in ("W", "WE")
        if not present:
            expect = "SLVERR"
        elif write:
            # the host refuses a partial write to a unit window before the monitor sees it
            expect = "OKAY" if offset in MASKS and access.strb == 0xF else "SLVERR"
            if expect == "OKAY" and offset == regs.MON_AID and aid_refused(access.data, num_inputs):
                expect = "SLVERR"
        else:
            expect = "OKAY" if offset in MASKS or offset in READ_ONLY else "SLVERR"
        if access.resp != expect:
            problems.append(f"host_log line {access.line}: {'write' if write else 'read'} of {access.addr:04x} "
                            f"answered {access.resp}, the monitor window expects {expect}")
        if not write and expect == "SLVERR" and access.resp == "SLVERR" and access.data != 0:
            problems.append(f"host_log line {access.line}: read of {access.addr:04x} answered SLVERR with data "
                            f"{access.data:08x}, expected 0")
        if write and present and offset == regs.MON_AID and access.strb == 0xF and aid_refused(access.data, num_inputs):
            refused += 1
        if not write and present and offset == regs.MON_REFUSED_COUNT and access.resp == "OKAY" \
                and access.data != refused:
            problems.append(f"host_log line {access.line}: MON_REFUSED_COUNT read {access.data}, model expects "
                            f"{refused}")
        if write and present and access.resp == "OKAY" and offset in MASKS:
            # The monitor answers in the cycle before the host's bvalid
            m = (access.cycle - 1) // defs.CLK_PER_SAMPLE
            writes.append(Write(m, offset, access.data, access.strb))
            if offset == regs.MON_AID:
                aiding.add(access.data & 0x3F)
    return writes, aiding, problems


class Settings:
    """Register values of the window, with the fields of the run and loop settings."""

    def __init__(self, values=None):
        self.values = dict(values or {})

    def copy(self):
        return Settings(self.values)

    def write(self, offset, data, strb=0xF):
        self.values[offset] = merge(self.values.get(offset, 0), data, strb) & MASKS[offset]

    def get(self, offset):
        return self.values.get(offset, 0)

    def field(self, offset, lsb, width):
        return (self.get(offset) >> lsb) & ((1 << width) - 1)

    @property
    def enable(self):
        return self.field(regs.MON_CTRL, regs.MON_CTRL_ENABLE, 1)

    @property
    def pll_close(self):
        return self.field(regs.MON_CTRL, regs.MON_CTRL_PLL_CLOSE, 1)

    @property
    def sll_close(self):
        return self.field(regs.MON_CTRL, regs.MON_CTRL_SLL_CLOSE, 1)

    @property
    def int_len(self):
        raw = self.field(regs.MON_CTRL, regs.MON_CTRL_INT_LEN_LSB, 5)
        return min(max(raw, 1), 20)

    @property
    def aid_ch(self):
        return self.field(regs.MON_AID, regs.MON_AID_CH_LSB, 6)

    @property
    def aid_input(self):
        return self.field(regs.MON_AID, regs.MON_AID_INPUT_LSB, defs.INPUT_SEL_W)

    @property
    def own_input(self):
        return self.field(regs.MON_AID, regs.MON_AID_OWN_INPUT, 1)

    @property
    def chip_ratio(self):
        return self.get(regs.MON_CHIP_RATIO)

    @property
    def carr_ratio(self):
        return self.get(regs.MON_CARR_RATIO)

    @property
    def code_offset(self):
        return self.get(regs.MON_CODE_OFFSET)

    @property
    def carr_offset(self):
        return self.get(regs.MON_CARR_OFFSET)

    @property
    def spacing(self):
        return self.get(regs.MON_SPACING)

    @property
    def sc_half(self):
        return max(self.field(regs.MON_SUBCARRIER, regs.MON_SC_HALF_LSB, defs.MON_SC_HALF_W), 1)

    @property
    def cos(self):
        return self.field(regs.MON_SUBCARRIER, regs.MON_SC_COS, 1)

    @property
    def chip_shift(self):
        return self.field(regs.MON_SUBCARRIER, regs.MON_CHIP_SHIFT_LSB, defs.MON_CHIP_SHIFT_W)

    @property
    def sll_tap(self):
        return min(max(self.get(regs.MON_SLL_TAP), 1), defs.MON_SLL_TAP_MAX)


@dataclass
class MonitorRecord:
    seq: int
    n_end: int
    channel: int
    gen: int
    int_len: int
    first: int
    pll_close: int
    sll_close: int
    flags: int
    shift: int
    chips: int
    sr: list
    si: list
    sat: list
    pll_rate: int
    pll_phase: int
    tau: int
    e_p16: int
    e_s16: int
    m_p: int
    m_off: int
    asym: int
    phi_end: int
    magnitudes: list = field(default_factory=list)
    applied: bool = False
    alarm: bool = False

    def entry(self, index):
        """Words 0 and 1 of entry `index`."""
        def word0(value):
            return ((defs.REC_TYPE_MONITOR << defs.MON_TYPE_LSB) | (index << defs.MON_INDEX_LSB)
                    | (value & ((1 << defs.MON_FIELD_W) - 1)))

        def word1(value):
            return ((self.seq & SEQ_MASK) << defs.MON_SEQ_LSB) | (value & ((1 << defs.MON_FIELD1_W) - 1))

        if index == defs.MON_ENTRY_HEADER:
            header = ((self.channel << defs.MON_HDR_CHANNEL_LSB) | (self.gen << defs.MON_HDR_GEN_LSB)
                      | (self.int_len << defs.MON_HDR_LEN_LSB) | (self.first << defs.MON_HDR_FIRST)
                      | (self.pll_close << defs.MON_HDR_PLL_CLOSE) | (self.sll_close << defs.MON_HDR_SLL_CLOSE)
                      | (self.flags << defs.MON_HDR_FLAGS_LSB) | (self.shift << defs.MON_HDR_SHIFT_LSB)
                      | (self.chips << defs.MON_HDR_CHIPS_LSB))
            return word0(self.n_end), word1(header)
        if defs.MON_ENTRY_DELAY0 <= index < defs.MON_ENTRY_DELAY0 + DELAYS:
            k = index - defs.MON_ENTRY_DELAY0
            return word0(self.sr[k]), word1((self.si[k] & MASK48) | (int(self.sat[k]) << defs.MON_DELAY_SAT))
        if index == defs.MON_ENTRY_PLL:
            return word0(self.pll_rate), word1(self.pll_phase & MASK48)
        if index == defs.MON_ENTRY_SLL:
            errors = ((self.e_p16 & 0xFFFF) << defs.MON_SLL_EP_LSB) | ((self.e_s16 & 0xFFFF) << defs.MON_SLL_ES_LSB)
            return word0(self.tau & MASK32), word1(errors)
        if index == defs.MON_ENTRY_POWER:
            return word0(self.m_p), word1(self.m_off)
        if index == defs.MON_ENTRY_SHAPE:
            return word0(self.asym), word1(self.phi_end & MASK48)
        raise IndexError(index)

    def words(self):
        out = []
        for index in range(defs.MON_ENTRIES):
            out.extend(self.entry(index))
        return out


@dataclass
class MonitorResult:
    records: list = field(default_factory=list)
    breaks: list = field(default_factory=list)
    lock_breaks: list = field(default_factory=list)
    starts: list = field(default_factory=list)
    aborts: list = field(default_factory=list)
    applies: list = field(default_factory=list)
    run_spans: list = field(default_factory=list)
    waiting_spans: list = field(default_factory=list)
    ambiguous: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    trace: dict = field(default_factory=dict)


class DelayState:
    """Chip sums, integration sums and flags of the 21 delays."""

    def __init__(self):
        self.last = None
        self.chip_i = [0] * DELAYS
        self.chip_q = [0] * DELAYS
        self.armed = [False] * DELAYS
        self.clear_integration()

    def clear_integration(self):
        self.sr = [0] * DELAYS
        self.si = [0] * DELAYS
        self.sat = [False] * DELAYS
        self.chips = 0


def square_terms(chip_i, chip_q, shift):
    """(a*a - b*b, 2*a*b, clamped) of chip sums, after the shift and the clamp to 16 bits."""
    a = chip_i >> shift
    b = chip_q >> shift
    ca = np.clip(a, -SQ_MAX, SQ_MAX)
    cb = np.clip(b, -SQ_MAX, SQ_MAX)
    clamped = (ca != a) | (cb != b)
    return ca * ca - cb * cb, 2 * ca * cb, clamped


def saturating_sum(total, values):
    """Adds values one at a time to a 48-bit saturating sum; returns (total, saturated)."""
    if len(values) == 0:
        return total, False
    bound = abs(total) + int(np.abs(values).sum())
    if bound <= SUM_MAX:
        return total + int(values.sum()), False
    saturated = False
    for value in values.tolist():
        total += value
        if total > SUM_MAX:
            total, saturated = SUM_MAX, True
        elif total < SUM_MIN:
            total, saturated = SUM_MIN, True
    return total, saturated


class Monitor:
    """The monitor over one reset segment."""

    def __init__(self, samples, taps, writes, lock_losses=None, end=None, trace=False):
        """samples: CondSamples; taps: dict channel -> TapRecord (a missing channel reads as idle);
        writes: Write list; lock_losses: dict channel -> dump samples of the loop's losses of lock."""
        self.samples = samples
        self.taps = taps
        self.writes = sorted(writes, key=lambda w: w.m)
        self.lock_losses = {ch: sorted(set(v)) for ch, v in (lock_losses or {}).items()}
        self.end = samples.count if end is None else min(end, samples.count)
        self.trace = trace
        self.result = MonitorResult()
        if trace:
            self.result.trace = {"n_end": [], "e_p16": [], "e_s16": [], "tau": [], "pll_rate": [], "step": []}

    # taps
    def _tap(self, channel):
        return self.taps.get(channel)

    def _tap_active(self, channel, n):
        tap = self._tap(channel)
        return tap is not None and n < tap.count and tap.state[n] == defs.CH_ACTIVE

    def _tap_epoch(self, channel, n):
        tap = self._tap(channel)
        return self._tap_active(channel, n) and bool(tap.epoch[n])

    def _tap_gen(self, channel, n):
        tap = self._tap(channel)
        return 0 if tap is None or n >= tap.count else int(tap.gen[n])

    # loop settings in force for an update computed from the integration ending on n_end
    def _loop_settings(self, n_end):
        settings = Settings()
        for write in self.writes:
            if write.offset not in LOOP_OFFSETS:
                continue
            if write.m + 1 < n_end:
                settings.write(write.offset, write.data, write.strb)
            elif write.m <= n_end + COMPUTE_SAMPLES:
                self.result.ambiguous.append(
                    f"loop setting {write.offset:#04x} written at sample {write.m}, while the update of the "
                    f"integration ending on {n_end} may be computed (order free)")
        return settings

    def run(self):
        result = self.result
        registers = Settings()
        in_force = Settings()
        mode = "off"
        writes = list(self.writes)
        write_index = 0
        seq = 0
        run_tag = 0
        end = self.end

        # event samples that can change what the monitor does
        def points_after(n):
            candidates = [end]
            if write_index < len(writes):
                candidates.append(max(writes[write_index].effect, n + 1))
            if pending is not None:
                candidates.append(max(pending["apply"], n + 1))
            channel = in_force.aid_ch if mode == "run" else registers.aid_ch
            tap = self._tap(channel)
            if tap is not None and mode in ("run", "wait"):
                upper = min(end, tap.count)
                if n + 1 < upper:
                    window = slice(n + 1, upper)
                    marks = tap.epoch[window] | (tap.state[window] != tap.state[n]) | (tap.gen[window] != tap.gen[n])
                    found = np.flatnonzero(marks)
                    if len(found):
                        candidates.append(n + 1 + int(found[0]))
            if mode == "run":
                for sample in self.lock_losses.get(in_force.aid_ch, ()):
                    if sample > n:
                        candidates.append(sample)
                        break
            return min(candidates)

        pending = None
        n = 0
        run = None
        while n < end:
            # run-setting and loop-setting writes taking effect on this sample
            while write_index < len(writes) and writes[write_index].effect <= n:
                write = writes[write_index]
                write_index += 1
                if write.offset not in MASKS:
                    continue
                registers.write(write.offset, write.data, write.strb)
                if write.offset in RUN_OFFSETS:
                    if mode == "run":
                        result.aborts.append(n)
                        result.run_spans.append((run["start"], n))
                    elif mode == "wait" and n > waiting_from:
                        result.waiting_spans.append((waiting_from, n))
                    pending = None
                    run = None
                    mode = "wait" if registers.enable else "off"
                    if mode == "wait":
                        waiting_from = n

            # breaks and integration ends
            if mode == "run":
                channel = in_force.aid_ch
                if not self._tap_active(channel, n) or self._tap_gen(channel, n) != run["gen"]:
                    result.breaks.append(n)
                    result.run_spans.append((run["start"], n))
                    pending = None
                    run = None
                    mode = "wait"
                    waiting_from = n
                elif self._tap_epoch(channel, n):
                    run["epochs"] += 1
                    if run["epochs"] >= in_force.int_len:
                        record, update = self._finish(run, in_force, n, seq)
                        seq += 1
                        result.records.append(record)
                        if run["marked"]:
                            result.breaks.append(n)
                            result.lock_breaks.append(n)
                            result.run_spans.append((run["start"], n))
                            pending = None
                            run = None
                            mode = "wait"
                            waiting_from = n
                        else:
                            pending = dict(update, apply=n + defs.MON_UPDATE_DELAY, tag=run["tag"], record=record)
                            run["epochs"] = 0
                            run["first"] = 0
                            run["marked"] = False
                            run["delays"].clear_integration()

            # run start
            if mode == "wait":
                channel = registers.aid_ch
                if self._tap_epoch(channel, n):
                    if n > waiting_from:
                        result.waiting_spans.append((waiting_from, n))
                    in_force = registers.copy()
                    run_tag += 1
                    tap = self._tap(channel)
                    phi = (int(tap.phase[n]) + (in_force.carr_offset << 16)) & MASK48
                    run = {"start": n, "tag": run_tag, "gen": int(tap.gen[n]), "phi": phi, "tau": 0, "pll_rate": 0,
                           "pll_phase": 0, "epochs": 0, "first": 1, "marked": False, "delays": DelayState()}
                    pending = None
                    mode = "run"
                    result.starts.append(n)

            # loop update
            if mode == "run" and pending is not None and pending["apply"] == n:
                if pending["tag"] == run["tag"]:
                    run["tau"] = pending["tau"]
                    run["pll_rate"] = pending["pll_rate"]
                    run["phi"] = (run["phi"] + pending["step"]) & MASK48
                    pending["record"].applied = True
                    result.applies.append(n)
                pending = None

            # loss of lock reported for a dump on this sample
            if mode == "run" and n in self.lock_losses.get(in_force.aid_ch, ()):
                run["marked"] = True

            stop = points_after(n)
            if mode == "run":
                self._process(run, in_force, n, stop)
            n = stop

        if mode == "run":
            result.run_spans.append((run["start"], end))
        elif mode == "wait" and end > waiting_from:
            result.waiting_spans.append((waiting_from, end))
        return result

    # sample processing
    def _process(self, run, settings, n0, n1):
        if n1 <= n0:
            return
        tap = self._tap(settings.aid_ch)
        count = n1 - n0
        rate = tap.rate[n0:n1]
        scaled = ((rate * settings.carr_ratio) >> 15) & MASK48
        increment = (scaled.astype(np.uint64) + np.uint64(run["pll_rate"] & MASK48)) & np.uint64(MASK48)
        steps = np.concatenate([np.zeros(1, dtype=np.uint64), np.cumsum(increment, dtype=np.uint64)])
        phi = (np.uint64(run["phi"]) + steps) & np.uint64(MASK48)
        run["phi"] = int(phi[-1])
        phi = phi[:-1]

        chip = tap.chip[n0:n1]
        frac = tap.frac[n0:n1]
        ratio = settings.chip_ratio
        derived = ((chip * ratio) << 20) + ((frac * ratio) >> 12)
        prompt = (derived + settings.code_offset + (run["tau"] & MASK32)) & MASK32

        if settings.own_input:
            source = np.full(count, settings.aid_input)
        else:
            source = tap.input[n0:n1]
        positions = np.arange(n0, n1)
        s_i = self.samples.i[source, positions]
        s_q = self.samples.q[source, positions]
        blank = self.samples.blank[source, positions]
        index = (phi >> np.uint64(43)).astype(np.int64)
        cos, sin = COS[index], SIN[index]
        w_i = s_i * cos + s_q * sin
        w_q = s_q * cos - s_i * sin
        w_i[blank] = 0
        w_q[blank] = 0

        delays = run["delays"]
        for k in range(DELAYS):
            phase = (prompt - (k - PROMPT) * settings.spacing) % (1 << 32)
            u = (phase >> 20) * settings.sc_half + (2048 if settings.cos else 0)
            value = 1 - 2 * ((u >> 12) & 1)
            previous = np.empty(count, dtype=np.int64)
            previous[1:] = phase[:-1]
            if delays.last is None:
                previous[0] = -1
            else:
                previous[0] = delays.last[k]
            ends = phase < previous
            self._delay(delays, k, ends, value * w_i, value * w_q, settings.chip_shift)
        delays.last = [int(((prompt[-1] - (k - PROMPT) * settings.spacing)) % (1 << 32)) for k in range(DELAYS)]

    def _delay(self, delays, k, ends, x_i, x_q, shift):
        count = len(x_i)
        positions = np.flatnonzero(ends)
        starts = np.concatenate([[0], positions])
        stops = np.concatenate([positions, [count]])
        abs_sum = np.concatenate([[0], np.cumsum(np.abs(x_i) + np.abs(x_q))])
        carry = abs(delays.chip_i[k]) + abs(delays.chip_q[k])
        bounds = abs_sum[stops] - abs_sum[starts]
        bounds[0] += carry
        if bounds.max() > CHIP_MAX:
            self._delay_scalar(delays, k, ends, x_i, x_q, shift)
            return
        sum_i = np.concatenate([[0], np.cumsum(x_i)])
        sum_q = np.concatenate([[0], np.cumsum(x_q)])
        chip_i = sum_i[stops] - sum_i[starts]
        chip_q = sum_q[stops] - sum_q[starts]
        chip_i[0] += delays.chip_i[k]
        chip_q[0] += delays.chip_q[k]
        ended_i = chip_i[:-1]
        ended_q = chip_q[:-1]
        if len(ended_i):
            if not delays.armed[k]:
                delays.armed[k] = True
                ended_i, ended_q = ended_i[1:], ended_q[1:]
            real, imag, clamped = square_terms(ended_i, ended_q, shift)
            delays.sr[k], sat_r = saturating_sum(delays.sr[k], real)
            delays.si[k], sat_i = saturating_sum(delays.si[k], imag)
            if sat_r or sat_i or bool(clamped.any()):
                delays.sat[k] = True
            if k == PROMPT:
                delays.chips = min(delays.chips + len(real), COUNT_MAX)
        delays.chip_i[k] = int(chip_i[-1])
        delays.chip_q[k] = int(chip_q[-1])

    def _delay_scalar(self, delays, k, ends, x_i, x_q, shift):
        chip_i, chip_q = delays.chip_i[k], delays.chip_q[k]
        for ended, value_i, value_q in zip(ends.tolist(), x_i.tolist(), x_q.tolist()):
            if ended:
                if delays.armed[k]:
                    a, b = chip_i >> shift, chip_q >> shift
                    ca, cb = clamp(a, -SQ_MAX, SQ_MAX), clamp(b, -SQ_MAX, SQ_MAX)
                    if ca != a or cb != b:
                        delays.sat[k] = True
                    delays.sr[k], sat_r = saturating_sum(delays.sr[k], np.array([ca * ca - cb * cb]))
                    delays.si[k], sat_i = saturating_sum(delays.si[k], np.array([2 * ca * cb]))
                    if sat_r or sat_i:
                        delays.sat[k] = True
                    if k == PROMPT:
                        delays.chips = min(delays.chips + 1, COUNT_MAX)
                else:
                    delays.armed[k] = True
                chip_i, chip_q = value_i, value_q
            else:
                chip_i += value_i
                chip_q += value_q
                if not CHIP_MIN <= chip_i <= CHIP_MAX or not CHIP_MIN <= chip_q <= CHIP_MAX:
                    delays.sat[k] = True
                    chip_i = clamp(chip_i, CHIP_MIN, CHIP_MAX)
                    chip_q = clamp(chip_q, CHIP_MIN, CHIP_MAX)
        delays.chip_i[k], delays.chip_q[k] = chip_i, chip_q

    # integration end: normalization, CORDIC, filters, flags
    def _finish(self, run, settings, n_end, seq):
        delays = run["delays"]
        loop = self._loop_settings(n_end)
        combined = 0
        for k in range(DELAYS):
            combined |= magnitude_code(delays.sr[k]) | magnitude_code(delays.si[k])
        length = combined.bit_length()
        shift = max(0, length - defs.MON_NORM_BITS)
        xs = [value >> shift for value in delays.sr]
        ys = [value >> shift for value in delays.si]
        magnitudes = [cordic(x, y)[1] for x, y in zip(xs, ys)]
        if xs[PROMPT] == 0 and ys[PROMPT] == 0:
            e_p16 = 0
        else:
            e_p16 = cordic(xs[PROMPT], ys[PROMPT])[0] >> 17
        d = loop.sll_tap
        early, late = magnitudes[PROMPT - d], magnitudes[PROMPT + d]
        x_s = (early + late) >> 2
        y_s = (early - late) >> 2
        e_s16 = 0 if x_s == 0 else clamp(cordic(x_s, y_s)[0] >> 14, -32767, 32767)

        tau, pll_rate, pll_phase = run["tau"], run["pll_rate"], run["pll_phase"]
        if run["first"]:
            tau = pll_rate = pll_phase = 0
        step = 0
        if settings.pll_close:
            pll_rate = wrap(pll_rate + gain(e_p16, loop.get(regs.MON_PLL_K2)), 48)
            step = wrap(gain(e_p16, loop.get(regs.MON_PLL_K1)), 48)
            pll_phase = wrap(pll_phase + step, 48)
        if settings.sll_close:
            tau = wrap(tau + gain(e_s16, loop.get(regs.MON_SLL_K1)), 32)
        run["pll_phase"] = pll_phase

        m_p = magnitudes[PROMPT]
        m_off = magnitudes[0] + magnitudes[DELAYS - 1]
        asym = sum(magnitudes[PROMPT + j] - magnitudes[PROMPT - j] for j in range(1, PROMPT + 1))
        flags = 0
        if 32 * m_p < loop.get(regs.MON_PRES_THR) * m_off:
            flags |= 1 << defs.MON_FLAG_ABSENT
        threshold = loop.get(regs.MON_ASYM_THR)
        if threshold and 16 * abs(asym) > threshold * m_p:
            flags |= 1 << defs.MON_FLAG_ASYMMETRY
        if m_p < (loop.get(regs.MON_POWER_MIN) << 16) >> shift:
            flags |= 1 << defs.MON_FLAG_POWER_LOW
        if any(delays.sat):
            flags |= 1 << defs.MON_FLAG_SATURATED
        if run["marked"]:
            flags |= 1 << defs.MON_FLAG_AID_LOCK_LOST

        record = MonitorRecord(
            seq=seq, n_end=n_end, channel=settings.aid_ch, gen=run["gen"], int_len=settings.int_len,
            first=run["first"], pll_close=settings.pll_close, sll_close=settings.sll_close, flags=flags, shift=shift,
            chips=delays.chips, sr=list(delays.sr), si=list(delays.si), sat=list(delays.sat), pll_rate=pll_rate,
            pll_phase=pll_phase, tau=tau, e_p16=e_p16, e_s16=e_s16, m_p=m_p, m_off=m_off, asym=asym,
            phi_end=run["phi"], magnitudes=magnitudes,
            alarm=bool(flags & loop.get(regs.MON_ALARM_MASK)))
        if self.trace:
            trace = self.result.trace
            for name, value in (("n_end", n_end), ("e_p16", e_p16), ("e_s16", e_s16), ("tau", tau),
                                ("pll_rate", pll_rate), ("step", step)):
                trace[name].append(value)
        return record, {"tau": tau, "pll_rate": pll_rate, "step": step}


# Samples by which a read may lag or lead what the monitor did on the sample grid
READ_LAG = 1
TAP_BREAK_SAMPLES = 3
RECORD_SAMPLES = COMPUTE_SAMPLES + 2


def _count_range(samples, low, high, lag):
    """Events surely counted by sample `low` and possibly counted by sample `high`."""
    return sum(1 for s in samples if s + lag < low), sum(1 for s in samples if s <= high)


def check_reads(accesses, result):
    """MON_STATUS, MON_RECORD_COUNT and MON_BREAK_COUNT reads against the monitor's timeline, where the
    timing leaves no doubt. Returns the disagreements as text."""
    problems = []
    tap_breaks = [b for b in result.breaks if b not in result.lock_breaks]
    ends = [r.n_end for r in result.records]
    for access in accesses:
        if access.cmd not in ("R", "RV") or access.resp != "OKAY":
            continue
        offset = access.addr - regs.CODELESS_WINDOW
        # MON_DROP_COUNT belongs to the symbol FIFO and MON_REFUSED_COUNT to monitor_writes, which judge them
        if offset not in READ_ONLY or offset in (regs.MON_DROP_COUNT, regs.MON_REFUSED_COUNT):
            continue
        high = access.sample
        low = (access.cycle - defs.CLK_PER_SAMPLE * READ_LAG) // defs.CLK_PER_SAMPLE
        value = access.data
        if offset == regs.MON_RECORD_COUNT:
            lo, hi = _count_range(ends, low, high, RECORD_SAMPLES)
            if not lo <= value <= hi:
                problems.append(f"host_log line {access.line}: MON_RECORD_COUNT {value} at sample {high}, "
                                f"model expects {lo}" + (f" to {hi}" if hi != lo else ""))
        elif offset == regs.MON_BREAK_COUNT:
            lo_tap, hi_tap = _count_range(tap_breaks, low, high, TAP_BREAK_SAMPLES)
            lo_lock, hi_lock = _count_range(result.lock_breaks, low, high, RECORD_SAMPLES)
            lo, hi = lo_tap + lo_lock, hi_tap + hi_lock
            if not lo <= value <= hi:
                problems.append(f"host_log line {access.line}: MON_BREAK_COUNT {value} at sample {high}, "
                                f"model expects {lo}" + (f" to {hi}" if hi != lo else ""))
        else:
            problems.extend(_check_status(access, value, low, high, result, ends))
    return problems


def _within(spans, sample):
    return any(start <= sample < stop for start, stop in spans)


def _check_status(access, value, low, high, result, ends):
    problems = []
    edges = [e for span in result.run_spans + result.waiting_spans for e in span] + result.starts
    if not any(low - TAP_BREAK_SAMPLES <= e <= high + TAP_BREAK_SAMPLES for e in edges):
        running = int(_within(result.run_spans, high))
        waiting = int(_within(result.waiting_spans, high))
        seen = (value >> regs.MON_STATUS_RUNNING & 1, value >> regs.MON_STATUS_WAITING & 1)
        if seen != (running, waiting):
            problems.append(f"host_log line {access.line}: MON_STATUS {value:08x} at sample {high} shows running "
                            f"{seen[0]} waiting {seen[1]}, model expects {running} and {waiting}")
    if not any(low - RECORD_SAMPLES <= e <= high + 1 for e in ends):
        done = [r for r in result.records if r.n_end < low]
        next_seq = len(done) & SEQ_MASK
        flags = done[-1].flags if done else 0
        seen_seq = (value >> regs.MON_STATUS_SEQ_LSB) & SEQ_MASK
        seen_flags = (value >> regs.MON_STATUS_FLAGS_LSB) & ((1 << defs.MON_FLAGS_W) - 1)
        if (seen_seq, seen_flags) != (next_seq, flags):
            problems.append(f"host_log line {access.line}: MON_STATUS {value:08x} at sample {high} shows sequence "
                            f"{seen_seq} and flags {seen_flags:#x}, model expects {next_seq} and {flags:#x}")
    return problems


ENTRY_NAMES = ["header"] + [f"delay {k}" for k in range(DELAYS)] + ["PLL", "SLL", "power", "shape"]


def entry_diffs(expected, seen):
    """Words of two records (52 each) compared entry by entry, as text."""
    out = []
    for index in range(defs.MON_ENTRIES):
        for word in range(2):
            e, s = expected[2 * index + word], seen[2 * index + word]
            if e != s:
                out.append(f"entry {index} ({ENTRY_NAMES[index]}) word {word} expected {e:016x} seen {s:016x}")
    return out
