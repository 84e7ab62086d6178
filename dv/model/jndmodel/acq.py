"""Acquisition: floating-point search surfaces with NumPy's FFT, and test signals at the point rate."""

from dataclasses import dataclass

import numpy as np


@dataclass(frozen=True)
class Cell:
    """One Doppler cell: fine NCO frequency in cycles per point and coarse shift in bins of the segment."""

    fine: float
    coarse: int = 0

    def cycles_per_point(self, size):
        return self.fine + self.coarse / size


def segment_slices(size, segments, two_period=True):
    """Start and length of each segment. Two-period segments step by half their length."""
    step = size // 2 if two_period else size
    return [(index * step, size) for index in range(segments)]


def points_needed(size, segments, two_period=True):
    start, length = segment_slices(size, segments, two_period)[-1]
    return start + length


def replica_spectrum(replica, size, two_period=True):
    """FFT of the replica, zero-padded over the second period when segments span two periods."""
    replica = np.asarray(replica, dtype=np.complex128)
    period = size // 2 if two_period else size
    if len(replica) != period:
        raise ValueError(f"replica has {len(replica)} points, expected {period}")
    padded = np.zeros(size, dtype=np.complex128)
    padded[:period] = replica
    return np.fft.fft(padded)


def surface(snapshot, replica, size, cells, segments, two_period=True):
    """Noncoherent surface, one row per cell and one column per searched lag.

    Entry [c, t] is the sum over segments s of |sum over n of y_s[n + t] * conj(r[n])|^2, where y_s is
    segment s mixed down by the cell's fine frequency (phase counted from the segment start) and by its
    coarse shift, and r is the replica. With two-period segments the replica covers the first half and
    lags 0 to size/2 - 1 are searched, so no lag wraps around the segment. A one-period segment is
    correlated circularly over all its lags, which is the plan that the two-period rule replaced.
    """
    snapshot = np.asarray(snapshot, dtype=np.complex128)
    spectrum_conj = np.conj(replica_spectrum(replica, size, two_period))
    lags = size // 2 if two_period else size
    index = np.arange(size)
    result = np.zeros((len(cells), lags))
    for row, cell in enumerate(cells):
        mixer = np.exp(-2j * np.pi * cell.fine * index)
        for start, length in segment_slices(size, segments, two_period):
            piece = snapshot[start:start + length]
            if len(piece) != length:
                raise ValueError(f"snapshot of {len(snapshot)} points is too short for {segments} segments")
            spectrum = np.fft.fft(piece * mixer)
            rotated = np.roll(spectrum, -cell.coarse)
            correlation = np.fft.ifft(rotated * spectrum_conj)
            result[row] += np.abs(correlation[:lags]) ** 2
    return result


def direct_correlation(snapshot, replica, size, cell, segment_start, lag):
    """One complex correlation value by the definition, without an FFT (for the self-tests)."""
    period = len(replica)
    position = (np.arange(period) + lag) % size
    piece = np.asarray(snapshot[segment_start:segment_start + size], dtype=np.complex128)
    mixed = piece[position] * np.exp(-2j * np.pi * cell.cycles_per_point(size) * position)
    return np.sum(mixed * np.conj(np.asarray(replica, dtype=np.complex128)))


@dataclass
class Peaks:
    cell: int
    lag: int
    peak: float
    second: float
    second_lag: int

    @property
    def ratio_db(self):
        if self.second <= 0:
            return np.inf
        return 10 * np.log10(self.peak / self.second)


def excluded(lags, centre, zone, circular=True):
    """Lags within `zone` of `centre`, counted around the searched range when circular."""
    distance = np.abs(np.arange(lags) - centre)
    if circular:
        distance = np.minimum(distance, lags - distance)
    return distance <= zone


def find_peaks(power, zone, circular=True):
    """Largest entry of the surface, and the largest entry of its row outside the exclusion zone.

    Ties go to the first cell, then the lowest lag, as np.argmax takes them.
    """
    flat = int(np.argmax(power))
    cell, lag = divmod(flat, power.shape[1])
    row = power[cell].copy()
    row[excluded(power.shape[1], lag, zone, circular)] = -np.inf
    second_lag = int(np.argmax(row))
    second = float(row[second_lag]) if np.isfinite(row[second_lag]) else 0.0
    return Peaks(cell, lag, float(power[cell, lag]), second, second_lag)


def cell_grid(fine_start, fine_step, fine_count, coarse_start=0, coarse_step=0, coarse_count=1):
    """Cells with the coarse shift in the outer loop and the fine frequency in the inner loop."""
    return [Cell(fine_start + f * fine_step, coarse_start + c * coarse_step)
            for c in range(coarse_count) for f in range(fine_count)]


# Test signals at the point rate
def code_samples(chips, chip_rate, chip0, count, boc=False):
    """Chip values (+1 or -1) of a repeating primary code sampled at `count` points."""
    position = chip0 + chip_rate * np.arange(count, dtype=np.float64)
    chip_index = np.floor(position).astype(np.int64)
    values = 1.0 - 2.0 * np.asarray(chips, dtype=np.float64)[np.mod(chip_index, len(chips))]
    if boc:
        values = values * np.where(position - np.floor(position) >= 0.5, -1.0, 1.0)
    return values, np.floor_divide(chip_index, len(chips))


def point_signal(chips, chip_rate, chip0, doppler, count, amplitude=1.0, phase=0.0, secondary=None,
                 secondary_chip0=0, noise_sigma=0.0, seed=0):
    """Complex signal at the point rate: code with secondary chips, carrier, and Gaussian noise.

    chip_rate: chips per point. chip0: code position at point 0. doppler: cycles per point.
    secondary_chip0: secondary chip in force during primary epoch 0. noise_sigma per rail.
    """
    values, epoch = code_samples(chips, chip_rate, chip0, count)
    if secondary is not None:
        secondary = np.asarray(secondary, dtype=np.float64)
        values = values * (1.0 - 2.0 * secondary[np.mod(epoch + secondary_chip0, len(secondary))])
    carrier = np.exp(1j * (2 * np.pi * doppler * np.arange(count) + phase))
    signal = amplitude * values * carrier
    if noise_sigma:
        rng = np.random.default_rng(seed)
        signal = signal + noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return signal


def replica_points(chips, chip_rate, period, boc=False):
    """One period of the replica at the point rate, from chip 0 of the code."""
    values, _ = code_samples(chips, chip_rate, 0.0, period, boc)
    return values


# Bit-accurate request, snapshot, replica, search and handoff (interface.rst, acquisition window)
from dataclasses import field as _field  # noqa: E402

from . import defs, regs  # noqa: E402
from .codes import CodeDef, lfsr_code, memory_code  # noqa: E402
from .lo import COS, SIN  # noqa: E402

MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
TIME_ONE = 1 << defs.ACQ_TIME_FRAC_W
REGION_POINTS = 1 << defs.ACQ_REGION_W

STAGING_MASKS = {
    regs.ACQ_CFG: regs.ACQ_CFG_MASK,
    regs.ACQ_CODE_LEN: regs.ACQ_CODE_FIELD_MASK,
    regs.ACQ_A_TAPS: regs.ACQ_CODE_FIELD_MASK,
    regs.ACQ_B_TAPS: regs.ACQ_CODE_FIELD_MASK,
    regs.ACQ_A_INIT: regs.ACQ_CODE_FIELD_MASK,
    regs.ACQ_B_INIT: regs.ACQ_CODE_FIELD_MASK,
    regs.ACQ_CODE_GEN: regs.ACQ_CODE_GEN_MASK,
    regs.ACQ_CELLS: regs.ACQ_CELLS_MASK,
    regs.ACQ_PEAK: regs.ACQ_PEAK_MASK,
    regs.ACQ_HO_CTRL: regs.ACQ_HO_CTRL_MASK,
    regs.ACQ_HO_PERIOD_HI: regs.ACQ_PERIOD_HI_MASK,
}
STAGING_OFFSETS = [4 * k for k in range(regs.ACQ_STAGING_WORDS)]


def staging_mask(offset):
    return STAGING_MASKS.get(offset, MASK32)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


@dataclass
class Request:
    """The staging registers copied by one push (offset -> value, named fields only)."""

    words: dict

    def word(self, offset):
        return self.words.get(offset, 0) & staging_mask(offset)

    @property
    def cfg(self):
        return self.word(regs.ACQ_CFG)

    @property
    def input(self):
        return bits(self.cfg, defs.ACFG_INPUT_LSB, defs.INPUT_SEL_W)

    @property
    def quant_shift(self):
        return bits(self.cfg, defs.ACFG_QUANT_LSB, defs.ACQ_QUANT_W)

    @property
    def log2n(self):
        return bits(self.cfg, defs.ACFG_LOG2N_LSB, defs.ACQ_LOG2N_W)

    @property
    def size(self):
        return 1 << self.log2n

    @property
    def segments(self):
        return bits(self.cfg, defs.ACFG_SEGMENTS_LSB, defs.ACQ_SEGMENTS_W)

    @property
    def boc(self):
        return bool(self.cfg >> defs.ACFG_BOC & 1)

    @property
    def memory(self):
        return bool(self.cfg >> defs.ACFG_MEM & 1)

    @property
    def rate(self):
        return self.word(regs.ACQ_RATE)

    @property
    def points(self):
        return (self.segments + 1) * self.size // 2

    @property
    def code(self):
        gen = self.word(regs.ACQ_CODE_GEN)
        return CodeDef(code_len=max(self.word(regs.ACQ_CODE_LEN), 2), a_taps=self.word(regs.ACQ_A_TAPS),
                       b_taps=self.word(regs.ACQ_B_TAPS), a_init=self.word(regs.ACQ_A_INIT),
                       b_init=self.word(regs.ACQ_B_INIT), a_stages=bits(gen, 0, 5), b_stages=bits(gen, 8, 5),
                       a_short=bits(gen, 16, defs.A_SHORT_W), memory=self.memory, boc=self.boc)

    @property
    def code_rate(self):
        rate = self.word(regs.ACQ_CODE_RATE)
        return min(rate, defs.CODE_RATE_MAX)

    @property
    def tag(self):
        return (self.log2n, self.boc, self.memory) + tuple(
            self.word(offset) for offset in range(regs.ACQ_CODE_LEN, regs.ACQ_CODE_RATE + 4, 4))

    @property
    def fine_counts(self):
        cells = self.word(regs.ACQ_CELLS)
        return bits(cells, defs.ACELLS_FINE_LSB, defs.ACQ_COUNT_W), bits(cells, defs.ACELLS_COARSE_LSB, defs.ACQ_COUNT_W)

    def fine(self, index):
        return (self.word(regs.ACQ_FINE_START) + index * self.word(regs.ACQ_FINE_STEP)) & MASK32

    def coarse(self, index):
        word = self.word(regs.ACQ_COARSE)
        return signed(word, 16) + index * signed(word >> 16, 16)

    @property
    def cells(self):
        """(fine index, fine word, coarse shift) in search order: fine outer, coarse inner."""
        fine_count, coarse_count = self.fine_counts
        return [(i, self.fine(i), self.coarse(j)) for i in range(fine_count) for j in range(coarse_count)]

    @property
    def threshold(self):
        return bits(self.word(regs.ACQ_PEAK), defs.APEAK_THRESHOLD_LSB, defs.ACQ_THRESHOLD_W)

    @property
    def zone(self):
        return bits(self.word(regs.ACQ_PEAK), defs.APEAK_ZONE_LSB, defs.ACQ_ZONE_W)

    @property
    def ho_channel(self):
        return bits(self.word(regs.ACQ_HO_CTRL), defs.AHO_CHANNEL_LSB, 6)

    @property
    def ho_en(self):
        return bool(self.word(regs.ACQ_HO_CTRL) >> defs.AHO_EN & 1)

    @property
    def template(self):
        return bits(self.word(regs.ACQ_HO_CTRL), defs.AHO_TEMPLATE_LSB, 2)

    def refusal(self, waiting, log2n_max=15, num_inputs=defs.MAX_INPUTS):
        """Why a push of this request is refused with `waiting` requests in the FIFO, or None."""
        if waiting >= defs.ACQ_FIFO_DEPTH:
            return "FIFO full"
        if self.input >= num_inputs:
            return f"input {self.input} absent"
        if not defs.ACQ_LOG2N_MIN <= self.log2n <= log2n_max:
            return f"LOG2N {self.log2n}"
        if self.segments == 0 or self.points > defs.ACQ_SNAP_POINTS:
            return f"{self.segments} segments at N = {self.size}"
        if not defs.ACQ_RATE_MIN <= self.rate <= defs.ACQ_RATE_MAX:
            return f"rate {self.rate:#x}"
        if 0 in self.fine_counts:
            return "no cells"
        return None

    @property
    def invalid(self):
        fine_count, coarse_count = self.fine_counts
        half = self.size // 2
        first, last = self.coarse(0), self.coarse(coarse_count - 1)
        return not (-half <= first < half and -half <= last < half)

    def snapshot_samples(self):
        """Samples from the stamp to the last one that the snapshot uses."""
        return -(-self.points * (1 << defs.ACQ_RATE_FRAC_W) // self.rate)

    def search_bound_cycles(self):
        fine_count, coarse_count = self.fine_counts
        return ((fine_count * coarse_count + 1) * self.segments + 6) * self.size + 2000


def resample(cond_i, cond_q, stamp, rate, shift, points):
    """Snapshot points from conditioned samples (blanked ones already 0), as 4-bit I and Q arrays."""
    one = 1 << defs.ACQ_RATE_FRAC_W
    count = -(-points * one // rate)
    if stamp + count > len(cond_i):
        raise ValueError(f"snapshot needs samples up to {stamp + count - 1}, the case has {len(cond_i)}")
    starts = np.array([-(-p * one // rate) for p in range(points)], dtype=np.int64)
    values_i = np.asarray(cond_i[stamp:stamp + count], dtype=np.int64)
    values_q = np.asarray(cond_q[stamp:stamp + count], dtype=np.int64)
    sums_i = np.add.reduceat(values_i, starts)
    sums_q = np.add.reduceat(values_q, starts)
    half = (1 << (shift - 1)) if shift else 0
    point_i = np.clip((sums_i + half) >> shift, -8, 7)
    point_q = np.clip((sums_q + half) >> shift, -8, 7)
    return point_i, point_q


def code_bits(request, mcode):
    """One epoch of the request's code."""
    code = request.code
    return memory_code(code, mcode) if code.memory else lfsr_code(code)


def replica(request, mcode):
    """v[n] for n < N/2 (the second half is zero)."""
    chips = code_bits(request, mcode)
    half = request.size // 2
    position = np.arange(half, dtype=np.int64) * (4 * request.code_rate)
    chip = (position >> 32) % request.code.code_len
    values = 1 - 2 * chips[chip].astype(np.int64)
    if request.boc:
        values = values * (1 - 2 * ((position >> 31) & 1))
    return values


def mix_segment(point_i, point_q, start, size, fine):
    """w[m] of one segment under the fine NCO, with the local-oscillator table."""
    xi = np.asarray(point_i[start:start + size], dtype=np.int64)
    xq = np.asarray(point_q[start:start + size], dtype=np.int64)
    theta = (np.arange(size, dtype=np.uint64) * np.uint64(fine)) & np.uint64(MASK32)
    k = (theta >> np.uint64(27)).astype(np.int64)
    return (xi * COS[k] + xq * SIN[k]) + 1j * (xq * COS[k] - xi * SIN[k])


def exact_surface(point_i, point_q, values, request, cells=None):
    """V of every cell in search order (rows) over lags 0 .. N/2 - 1, by NumPy's FFT in double precision."""
    size = request.size
    half = size // 2
    padded = np.zeros(size)
    padded[:half] = values
    conj_code = np.conj(np.fft.fft(padded))
    scale = 2.0 ** (2 * request.log2n - defs.ACQ_SURF_BASE)
    cells = request.cells if cells is None else cells
    result = np.zeros((len(cells), half))
    spectra = {}
    for row, (_, fine, shift) in enumerate(cells):
        for segment in range(request.segments):
            key = (fine, segment)
            if key not in spectra:
                spectra[key] = np.fft.fft(mix_segment(point_i, point_q, segment * half, size, fine))
            rotated = conj_code[(np.arange(size) - shift) % size]
            correlation = np.fft.ifft(spectra[key] * rotated)[:half]
            result[row] += np.abs(correlation) ** 2
        result[row] /= scale
        if len(spectra) > 2 * request.segments:
            spectra.clear()
    return result


@dataclass
class Search:
    """Model outcome of a search: winning cell, lag, PEAK and SECOND, and how close the runners-up are."""

    cell: int
    fine_index: int
    fine: int
    shift: int
    lag: int
    peak: float
    second: float
    found: bool
    cell_margin_db: float
    lag_margin_db: float
    threshold_margin_db: float
    cell_peaks: list = _field(default_factory=list)


def search(power, request):
    """Peak rules of the specification on a model surface (rows in search order)."""
    cell_peaks = power.max(axis=1)
    winner = 0
    for row in range(1, len(cell_peaks)):
        if cell_peaks[row] > cell_peaks[winner]:
            winner = row
    lag = int(np.argmax(power[winner]))
    peak = float(power[winner, lag])
    half = power.shape[1]
    distance = np.abs(np.arange(half) - lag)
    distance = np.minimum(distance, half - distance)
    outside = power[winner][distance > request.zone]
    second = float(outside.max()) if len(outside) else 0.0
    others = np.delete(cell_peaks, winner)
    cell_margin = 10 * np.log10(peak / others.max()) if len(others) and others.max() > 0 else np.inf
    row = power[winner].copy()
    row[lag] = -np.inf
    runner = row.max() if half > 1 else 0.0
    lag_margin = 10 * np.log10(peak / runner) if runner > 0 else np.inf
    found = peak * (1 << defs.ACQ_THRESHOLD_FRAC_W) >= request.threshold * second
    if second > 0 and request.threshold > 0:
        threshold_margin = abs(10 * np.log10(peak * (1 << defs.ACQ_THRESHOLD_FRAC_W) / (request.threshold * second)))
    else:
        threshold_margin = np.inf
    index, fine, shift = request.cells[winner]
    return Search(winner, index, fine, shift, lag, peak, second, bool(found), float(cell_margin),
                  float(lag_margin), float(threshold_margin), cell_peaks.tolist())


@dataclass
class Handoff:
    carr_rate: int
    code_rate: int
    period: int
    epoch_time: int
    start_offset: int
    start_sample: int
    start_frac: int


def handoff(request, stamp, fine, shift, lag):
    """Handoff arithmetic: rates, the first code epoch at least the margin after the stamp, start words."""
    words = request.word
    log2n = request.log2n
    doppler = shift * (1 << (32 - log2n)) + signed(fine, 32)
    carr = (doppler * request.rate) >> defs.ACQ_CARR_SHIFT
    carr_word = carr & MASK48
    carr_signed = signed(carr_word, 48)
    code_k = signed(words(regs.ACQ_HO_CODE_K), 32)
    code_rate = (words(regs.ACQ_HO_CODE_BASE) + ((carr_signed * code_k) >> defs.ACQ_CODE_K_SHIFT)) & MASK32
    base_period = words(regs.ACQ_HO_PERIOD_LO) | (words(regs.ACQ_HO_PERIOD_HI) << 32)
    period_k = signed(words(regs.ACQ_HO_PERIOD_K), 32)
    period = (base_period + ((carr_signed * period_k) >> defs.ACQ_PERIOD_K_SHIFT)) & MASK48
    epoch_time = lag * words(regs.ACQ_HO_SPP) + signed(words(regs.ACQ_HO_OFFSET), 32)
    margin = words(regs.ACQ_HO_MARGIN) * TIME_ONE
    remaining = margin - epoch_time
    if remaining <= 0:
        estimate = 0
    else:
        estimate = ((remaining >> defs.ACQ_TIME_FRAC_W) * words(regs.ACQ_HO_INV_PERIOD)) >> defs.ACQ_INV_PERIOD_SHIFT
    candidates = ([estimate - 1] if estimate >= 1 else []) + [estimate, estimate + 1]
    count = estimate + 1
    for candidate in candidates:
        if epoch_time + candidate * period >= margin:
            count = candidate
            break
    time = epoch_time + count * period
    whole = -(-time // TIME_ONE)
    delta = whole * TIME_ONE - time
    start_sample = (stamp + whole) & MASK64
    start_frac = ((delta * code_rate) >> defs.ACQ_FRAC_SHIFT) & MASK32
    return Handoff(carr_word, code_rate, period, time, whole, start_sample, start_frac)


def handoff_words(template_words, result):
    """Shadow words 0 to 23 of a handoff load."""
    words = [int(w) & MASK32 for w in template_words[:16]] + [0] * 8
    words[defs.CTX_CARR_RATE_LO] = result.carr_rate & MASK32
    words[defs.CTX_CARR_RATE_HI] = result.carr_rate >> 32
    words[defs.CTX_CODE_RATE] = result.code_rate
    words[defs.CTX_START_FRAC] = result.start_frac
    words[defs.CTX_START_PHASE] = 0
    words[defs.CTX_START_SAMPLE_LO] = result.start_sample & MASK32
    words[defs.CTX_START_SAMPLE_HI] = (result.start_sample >> 32) & MASK32
    words[defs.CTX_WARM] = 0
    return words


# Result record
RECORD_FIELDS = [
    (defs.AREC_TYPE_LSB, 8, "type"), (defs.AREC_STATUS_LSB, defs.ACQ_STATUS_W, "status"),
    (defs.AREC_HO_EN, 1, "HO_EN"), (defs.AREC_CACHED, 1, "cached"), (defs.AREC_INPUT_LSB, 2, "input"),
    (defs.AREC_INPUT_HI, 1, "input bit 2"),
    (defs.AREC_SEQ_LSB, defs.ACQ_SEQ_W, "sequence"), (defs.AREC_CHANNEL_LSB, 6, "channel"),
    (defs.AREC_SHIFT_LSB, 4, "value shift"), (defs.AREC_LOG2N_LSB, 4, "LOG2N"), (defs.AREC_FINE_LSB, 8, "fine index"),
    (defs.AREC_SEGMENTS_LSB, 6, "segments"), (defs.AREC_STAMP_LSB, defs.AREC_STAMP_W, "stamp"),
    (defs.AREC_COARSE_LSB, 16, "coarse shift"), (defs.AREC_PEAK_LSB, 32, "peak"), (defs.AREC_SECOND_LSB, 32, "second"),
    (defs.AREC_START_LSB, 48, "start sample"), (defs.AREC_LAG_LSB, 15, "lag"),
]
FIELD_NAMES = [name for _, _, name in RECORD_FIELDS]


def record_value(words):
    value = 0
    for index, word in enumerate(words):
        value |= (int(word) & MASK64) << (64 * index)
    return value


def unpack_record(words):
    value = record_value(words)
    fields = {name: bits(value, lsb, width) for lsb, width, name in RECORD_FIELDS}
    fields["coarse shift"] = signed(fields["coarse shift"], 16)
    # "input" is the whole select, and its bit 2 is compared once more on its own
    fields["input"] |= fields["input bit 2"] << 2
    used = 0
    for lsb, width, _ in RECORD_FIELDS:
        used |= ((1 << width) - 1) << lsb
    fields["other bits"] = value & ~used & ((1 << defs.AREC_W) - 1)
    return fields


def value_shift(peak):
    shift = 0
    while int(peak) >> shift >= 1 << 32:
        shift += 1
    return shift


@dataclass
class Expected:
    """Expected record of one request, with the fields that are compared within a tolerance or not at all."""

    fields: dict
    peak: float = None
    second: float = None
    free: tuple = ()
    search: Search = None
    handoff: Handoff = None
    notes: list = _field(default_factory=list)


def expected_record(request, seq, status, stamp=0, cached=False, result=None, ho=None):
    """Record fields for a request that ended with `status` (numbers from ACQ_* in jnd_defs.vh)."""
    fields = {name: 0 for name in FIELD_NAMES}
    fields.update({"type": defs.REC_TYPE_ACQ, "status": status, "HO_EN": int(request.ho_en), "cached": int(cached),
                   "input": request.input, "input bit 2": request.input >> 2, "sequence": seq & 0xFFFF, "channel": request.ho_channel,
                   "LOG2N": request.log2n, "segments": request.segments, "stamp": stamp & ((1 << 48) - 1),
                   "other bits": 0})
    expected = Expected(fields)
    if status in (defs.ACQ_FOUND, defs.ACQ_NOT_FOUND, defs.ACQ_TARGET_BUSY, defs.ACQ_REFUSED) and result is not None:
        fields.update({"fine index": result.fine_index, "coarse shift": result.shift, "lag": result.lag})
        fields["value shift"] = value_shift(result.peak)
        expected.peak, expected.second = result.peak, result.second
        expected.search = result
        if ho is not None:
            fields["start sample"] = ho.start_sample & MASK48
            expected.handoff = ho
    return expected


def compare_record(expected, words, tolerance_db=0.5):
    """Field differences between the expected record and the words seen; PEAK and SECOND within tolerance."""
    seen = unpack_record(words)
    diffs = []
    for name in FIELD_NAMES + ["other bits"]:
        if name in expected.free or name in ("peak", "second"):
            continue
        if name == "value shift" and expected.peak is not None:
            continue
        if seen[name] != expected.fields[name]:
            diffs.append(f"{name} expected {expected.fields[name]:#x} seen {seen[name]:#x}")
    if expected.peak is None:
        for name in ("peak", "second"):
            if seen[name] != 0 and name not in expected.free:
                diffs.append(f"{name} expected 0 seen {seen[name]:#x}")
        return diffs, {}
    shift = seen["value shift"]
    peak_seen = seen["peak"] << shift
    second_seen = seen["second"] << shift
    figures = {}
    if abs(shift - expected.fields["value shift"]) > 1:
        diffs.append(f"value shift expected {expected.fields['value shift']} seen {shift}")
    if seen["peak"] >> 31 == 0 and shift > 0:
        diffs.append(f"value shift {shift} is not the smallest that brings PEAK below 2^32")
    for name, model, value in (("peak", expected.peak, peak_seen), ("second", expected.second, second_seen)):
        if model == 0 and value == 0:
            figures[name] = 0.0
            continue
        if model <= 0 or value <= 0:
            diffs.append(f"{name} expected {model:.4g} seen {value}")
            continue
        error = 10 * np.log10(value / model)
        figures[name] = error
        if abs(error) > tolerance_db:
            diffs.append(f"{name} {value} is {error:+.2f} dB from the model's {model:.6g}")
    return diffs, figures


def pack_record(expected):
    """Record words of an expectation, with PEAK and SECOND rounded (for stand-ins of the testbench)."""
    fields = dict(expected.fields)
    value = 0
    for lsb, width, name in RECORD_FIELDS:
        if name in ("peak", "second"):
            continue
        value |= (int(fields[name]) & ((1 << width) - 1)) << lsb
    if expected.peak is not None:
        shift = value_shift(round(expected.peak))
        value &= ~(0xF << defs.AREC_SHIFT_LSB)
        value |= shift << defs.AREC_SHIFT_LSB
        value |= (int(round(expected.peak)) >> shift) << defs.AREC_PEAK_LSB
        value |= (int(round(expected.second)) >> shift) << defs.AREC_SECOND_LSB
    return [(value >> (64 * k)) & MASK64 for k in range(defs.ACQ_WORDS)]
