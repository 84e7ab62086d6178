"""Reference of the acquisition engine, written from the interface
specification (Acquisition window): resampler, code replica, surfaces in
floating point with numpy.fft, and the handoff arithmetic on integers."""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "codegen"))
from codegen_ref import Code, lfsr_epoch, memory_epoch  # noqa: E402

LO_COS = [round(15 * math.cos(2 * math.pi * (k + 0.5) / 32)) for k in range(32)]
LO_SIN = [round(15 * math.sin(2 * math.pi * (k + 0.5) / 32)) for k in range(32)]
SNAP_POINTS = 131072
MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Request:
    """Staging words of one request, by name (the window's register names)."""

    NAMES = ["CFG", "RATE", "CODE_LEN", "A_TAPS", "B_TAPS", "A_INIT", "B_INIT", "CODE_GEN",
             "CODE_RATE", "FINE_START", "FINE_STEP", "COARSE", "CELLS", "PEAK", "HO_CTRL",
             "HO_MARGIN", "HO_SPP", "HO_OFFSET", "HO_PERIOD_LO", "HO_PERIOD_HI", "HO_PERIOD_K",
             "HO_INV_PERIOD", "HO_CODE_BASE", "HO_CODE_K"]

    def __init__(self, **words):
        self.words = {name: 0 for name in self.NAMES}
        for name, value in words.items():
            self.words[name] = value & MASK32

    def __getitem__(self, name):
        return self.words[name]

    @property
    def input(self):
        return self["CFG"] & 7

    @property
    def quant(self):
        return (self["CFG"] >> 4) & 7

    @property
    def log2n(self):
        return (self["CFG"] >> 8) & 15

    @property
    def segments(self):
        return (self["CFG"] >> 16) & 63

    @property
    def boc(self):
        return (self["CFG"] >> 24) & 1

    @property
    def mem(self):
        return (self["CFG"] >> 25) & 1

    @property
    def fine_count(self):
        return self["CELLS"] & 255

    @property
    def coarse_count(self):
        return (self["CELLS"] >> 16) & 255

    @property
    def threshold(self):
        return self["PEAK"] & 0xFFFF

    @property
    def zone(self):
        return (self["PEAK"] >> 16) & 0x3FFF

    @property
    def ho_en(self):
        return (self["HO_CTRL"] >> 8) & 1

    @property
    def ho_channel(self):
        return self["HO_CTRL"] & 63

    @property
    def ho_template(self):
        return (self["HO_CTRL"] >> 12) & 3

    def fine(self, index):
        return signed(self["FINE_START"] + index * self["FINE_STEP"], 32)

    def coarse(self, index):
        start = signed(self["COARSE"], 16)
        step = signed(self["COARSE"] >> 16, 16)
        return signed(start + index * step, 16)

    def points(self):
        return (self.segments + 1) * (1 << (self.log2n - 1))

    def code(self):
        gen = self["CODE_GEN"]
        return Code(mem=bool(self.mem), a_taps=self["A_TAPS"], b_taps=self["B_TAPS"],
                    a_init=self["A_INIT"], b_init=self["B_INIT"], a_stages=gen & 31,
                    b_stages=(gen >> 8) & 31, a_short=(gen >> 16) & 0x1FFF)

    def push_ok(self, log2n_max):
        log2n = self.log2n
        if log2n < 12 or log2n > log2n_max:
            return False
        if self.segments == 0 or self.points() > SNAP_POINTS:
            return False
        if self["RATE"] < (1 << 27) or self["RATE"] > (1 << 31):
            return False
        return self.fine_count != 0 and self.coarse_count != 0

    def coarse_ok(self):
        half = 1 << (self.log2n - 1)
        first = self.coarse(0)
        last = signed(self["COARSE"], 16) + (self.coarse_count - 1) * signed(self["COARSE"] >> 16, 16)
        return -half <= first < half and -half <= last < half


def code_chips(request, count, mc_image):
    """The first `count` chips of the request's code from chip 0, over epochs."""
    length = max(request["CODE_LEN"] & 0x1FFFFFF, 2)
    code = request.code()
    if code.mem:
        epoch = memory_epoch(code, length, length, mc_image)
    else:
        epoch = lfsr_epoch(code, length, length)
    epoch = np.array(epoch, dtype=np.int64)
    reps = count // length + 1
    return np.tile(epoch, reps)[:count]


def replica(request, mc_image):
    """v[n] of the specification: +1, -1 or 0."""
    n_points = 1 << request.log2n
    half = n_points // 2
    rate = request["CODE_RATE"]
    rate = min(rate, 0x7FFFFFFF)
    chip = 0
    frac = 0
    chips_needed = (half * 4 * rate >> 32) + 4
    chips = code_chips(request, chips_needed, mc_image)
    v = np.zeros(n_points)
    for n in range(half):
        value = 1 - 2 * int(chips[chip])
        if request.boc:
            value *= 1 - 2 * (frac >> 31)
        v[n] = value
        frac += 4 * rate
        chip += frac >> 32
        frac &= MASK32
    return v


def resample(samples_i, samples_q, blank, start, request):
    """Snapshot points (I and Q arrays) from the conditioned samples of the
    selected input, sample index `start` first."""
    rate = request["RATE"]
    shift = request.quant
    half = (1 << (shift - 1)) if shift else 0
    count = request.points()
    points_i = np.zeros(count, dtype=np.int64)
    points_q = np.zeros(count, dtype=np.int64)
    acc_i = acc_q = 0
    phase = 0
    index = start
    made = 0
    while made < count:
        if index < len(samples_i) and not blank[index]:
            acc_i += int(samples_i[index])
            acc_q += int(samples_q[index])
        phase += rate
        index += 1
        if phase >= 1 << 31:
            phase -= 1 << 31
            points_i[made] = min(7, max(-8, (acc_i + half) >> shift))
            points_q[made] = min(7, max(-8, (acc_q + half) >> shift))
            acc_i = acc_q = 0
            made += 1
    return points_i, points_q


def mix(points_i, points_q, freq):
    """Fine NCO mix of one segment, phase 0 at its first point."""
    m = np.arange(points_i.size, dtype=np.int64)
    theta = (m * (freq & MASK32)) & MASK32
    k = theta >> 27
    cos = np.array(LO_COS)[k]
    sin = np.array(LO_SIN)[k]
    return (points_i * cos + points_q * sin) + 1j * (points_q * cos - points_i * sin)


def surfaces(points_i, points_q, request, v):
    """V[cell][tau] in floating point, cells in search order (fine outer)."""
    log2n = request.log2n
    n_points = 1 << log2n
    half = n_points // 2
    code_fft = np.conj(np.fft.fft(v))
    result = {}
    for fine_index in range(request.fine_count):
        freq = request.fine(fine_index)
        spectra = []
        for segment in range(request.segments):
            start = segment * half
            w = mix(points_i[start:start + n_points], points_q[start:start + n_points], freq)
            spectra.append(np.fft.fft(w))
        for coarse_index in range(request.coarse_count):
            shift = request.coarse(coarse_index)
            rotated = np.roll(code_fft, shift)
            total = np.zeros(half)
            for spectrum in spectra:
                y = np.fft.ifft(spectrum * rotated)[:half]
                total += np.abs(y) ** 2
            result[(fine_index, coarse_index)] = total / 2.0 ** (2 * log2n - 19)
    return result


def peaks(surface_map, request):
    """Winning cell, its peak and lag, and the second peak outside the zone."""
    best = None
    for fine_index in range(request.fine_count):
        for coarse_index in range(request.coarse_count):
            surface = surface_map[(fine_index, coarse_index)]
            lag = int(np.argmax(surface))
            value = surface[lag]
            if best is None or value > best[0]:
                best = (value, lag, fine_index, coarse_index)
    value, lag, fine_index, coarse_index = best
    second = second_peak(surface_map[(fine_index, coarse_index)], lag, request.zone)
    return {"peak": value, "lag": lag, "fine": fine_index, "coarse": coarse_index,
            "shift": request.coarse(coarse_index), "freq": request.fine(fine_index),
            "second": second}


def second_peak(surface, lag, zone):
    """Largest value over the lags whose circular distance from lag is more
    than zone, or 0 when there is none."""
    half = surface.size
    distance = np.abs(np.arange(half) - lag)
    distance = np.minimum(distance, half - distance)
    outside = surface[distance > zone]
    return float(outside.max()) if outside.size else 0.0


def found(peak, second, threshold):
    return peak * 4096 >= threshold * second


def handoff(request, stamp, lag, shift, freq):
    """Handoff arithmetic of the specification, step by step, on integers."""
    log2n = request.log2n
    rate = request["RATE"]
    doppler = shift * (1 << (32 - log2n)) + freq
    carr = (doppler * rate) >> 15
    carr_word = carr & MASK48
    carr_signed = signed(carr_word, 48)
    code_rate = (request["HO_CODE_BASE"] + ((carr_signed * signed(request["HO_CODE_K"], 32)) >> 54)) & MASK32
    period0 = request["HO_PERIOD_LO"] | ((request["HO_PERIOD_HI"] & 0xFFFF) << 32)
    period = (period0 + ((carr_signed * signed(request["HO_PERIOD_K"], 32)) >> 40)) & MASK48
    epoch = lag * request["HO_SPP"] + signed(request["HO_OFFSET"], 32)
    target = request["HO_MARGIN"] << 24
    distance = target - epoch
    if distance <= 0:
        estimate = 0
    else:
        estimate = ((distance >> 24) * request["HO_INV_PERIOD"]) >> 42
    candidates = ([estimate - 1] if estimate >= 1 else []) + [estimate, estimate + 1]
    chosen = estimate + 1
    for k in candidates:
        if epoch + k * period >= target:
            chosen = k
            break
    t = epoch + chosen * period
    ceil = -((-t) >> 24)
    start = (stamp + ceil) & MASK64
    delta = ceil * (1 << 24) - t
    frac = ((delta * code_rate) >> 22) & MASK32
    return {"carr": carr_word, "code_rate": code_rate, "start": start, "frac": frac,
            "period": period, "k": chosen}


def handoff_words(request, template_words, result):
    words = list(template_words[:16])
    words += [result["carr"] & MASK32, result["carr"] >> 32, result["code_rate"], result["frac"], 0,
              result["start"] & MASK32, result["start"] >> 32, 0]
    return words


def value_shift(peak):
    shift = 0
    while (peak >> shift) >= 1 << 32:
        shift += 1
    return shift


# Abort timing, in cycles after the pop of the request (Abort and reset)
ABORT_ACTS = 2
REQUEST_START = 6
INVALID_DECIDED = 4
ABORTED, INVALID = 4, 5


def abort_record(delay, invalid):
    """Status of the record, and whether it carries the stamp, for a request
    whose first abort is seen `delay` cycles after its pop (0 or more). A
    valid request is taken to be still before its outcome."""
    if invalid:
        return (ABORTED if delay <= INVALID_DECIDED else INVALID), False
    return ABORTED, max(delay, ABORT_ACTS) >= REQUEST_START


def abort_before_outcome(abort, decision, ho_en):
    """Whether an abort seen in cycle `abort` aborts a valid request whose
    outcome is decided in cycle `decision`. With HO_EN clear that is the cycle
    of the ratio test's result, in which an abort still acts, and with HO_EN
    set and the test passed the cycle in which the load request is raised,
    in which it no longer does."""
    return abort < decision if ho_en else abort <= decision


def start_stamp(pop_sample, pop_phase):
    """Stamp of a request popped in a cycle with this sample count and grid
    phase (0 in the cycle of the tick): the count in the cycle in which the
    request starts, plus two."""
    return pop_sample + (1 if pop_phase + REQUEST_START >= 8 else 0) + 2


class TemplateWindow:
    """The template words and ACQ_TPL_ADDR as the host sees them, with the
    guard: a write is refused while a request that names its template with
    HO_EN set waits in the FIFO or is in progress before its record. Fed the
    bench's events in order, it gives the answer every template access must
    have and, in push order, the words that each request hands off with
    (those at its push)."""

    PUSH, CTRL, TPL_ADDR, TPL_DATA, HO_CTRL = 0x60, 0x64, 0x68, 0x6C, 0x38

    def __init__(self):
        self.pushed = []
        self.reset()

    def reset(self):
        self.words = [0] * 64
        self.address = 0
        self.ho_ctrl = 0
        self.next_seq = 0
        self.waiting = []
        self.running = {}

    def guarded(self, template):
        named = list(self.waiting) + list(self.running.values())
        return any(ho_en and tpl == template for _, ho_en, tpl in named)

    def pop(self):
        if self.waiting:
            entry = self.waiting.pop(0)
            self.running[entry[0]] = entry

    def record(self, seq):
        self.running.pop(seq, None)

    def access(self, write, offset, data, pushed=True):
        """Expected (err, read data) of one access, or None for an access
        that the template window does not judge."""
        if write and offset == self.HO_CTRL:
            self.ho_ctrl = data & 0x313F
        elif write and offset == self.PUSH and pushed:
            entry = (self.next_seq, (self.ho_ctrl >> 8) & 1, (self.ho_ctrl >> 12) & 3)
            self.waiting.append(entry)
            self.pushed.append(list(self.words))
            self.next_seq = (self.next_seq + 1) & 0xFFFF
        elif write and offset == self.CTRL and data & 2:
            self.waiting = []
        elif offset == self.TPL_ADDR:
            if write:
                self.address = data & 63
                return 0, None
            return 0, self.address
        elif offset == self.TPL_DATA:
            if write and self.guarded(self.address >> 4):
                return 1, None
            value = self.words[self.address]
            if write:
                self.words[self.address] = data
            self.address = (self.address + 1) % 64
            return 0, None if write else value
        return None


def template_replay(accesses, pops, records, resets):
    """Runs TemplateWindow over a bench log. A write is judged in the cycle
    before its answer, so a record pushed in that cycle or later still
    guards it, while a pop is taken up to the answer's own cycle, ahead of a
    flush answered in that cycle. Gives the expected answers by access index
    and the window."""
    window = TemplateWindow()
    events = ([(p["cycle"], 0, "pop", None) for p in pops]
              + [(r["cycle"], 1, "record", (r["words"][0] >> 16) & 0xFFFF) for r in records]
              + [(c, 2, "reset", None) for c in resets])
    events.sort()
    expected = {}
    for index, access in enumerate(accesses):
        answer = access["cycle"]
        while events:
            cycle, _, kind, value = events[0]
            if kind == "pop" and cycle > answer or kind != "pop" and cycle >= answer:
                break
            events.pop(0)
            if kind == "pop":
                window.pop()
            elif kind == "record":
                window.record(value)
            else:
                window.reset()
        outcome = window.access(access["write"], access["addr"], access["data"], access["err"] == 0)
        if outcome is not None:
            expected[index] = outcome
    return expected, window
