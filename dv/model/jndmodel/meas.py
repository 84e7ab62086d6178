"""Measurement record sets, symbol records and ring streams."""

from dataclasses import dataclass, field

from . import defs

HEADER_TYPE_LSB = 0
HEADER_PHASES_LSB = defs.MEAS_HDR_PHASE_LO_LSB
HEADER_PHASES_HI_LSB = defs.MEAS_HDR_PHASE_HI_LSB
HEADER_TMARK_FLAG = 28
HEADER_SEQ_LSB = 32
SET_BYTES = defs.MEAS_SET_WORDS * 8
SYMBOL_BYTES = defs.SYM_WORDS * 8


def header_words(seq, sample, phases, tmark_seen, tmark):
    word0 = defs.REC_TYPE_MEAS | (int(tmark_seen) << HEADER_TMARK_FLAG) | ((seq & 0xFFFFFFFF) << HEADER_SEQ_LSB)
    for k, phase in enumerate(phases):
        word0 |= (phase & 7) << defs.header_phase_lsb(k)
    cycle = sample * defs.CLK_PER_SAMPLE
    mask = (1 << 64) - 1
    return [word0, sample & mask, cycle & mask, tmark & mask]


@dataclass
class RecordSet:
    """One epoch: the header and the 64 captures (Capture objects in channel order)."""

    seq: int
    sample: int
    phases: list
    tmark_seen: bool
    tmark: int
    captures: list

    def words(self):
        words = header_words(self.seq, self.sample, self.phases, self.tmark_seen, self.tmark)
        for capture in self.captures:
            words.extend(capture.meas_words())
        return words


def symbol_words(dump, saturation, polarity):
    """Symbol record of a data dump: the data prompt with the dump sample and channel."""
    value_i, value_q = dump.acc[defs.ACC_DATA_PROMPT]
    word0 = ((dump.sample & ((1 << 48) - 1)) | ((dump.channel & 0x3F) << 48) | (int(saturation) << 54)
             | (int(polarity) << 55) | (defs.REC_TYPE_SYMBOL << 56))
    word1 = (value_i & 0xFFFFFFFF) | ((value_q & 0xFFFFFFFF) << 32)
    return [word0, word1]


def words_to_bytes(words):
    return b"".join(int(w).to_bytes(8, "little") for w in words)


def bytes_to_words(data):
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


@dataclass
class Burst:
    addr: int
    resp: int
    data: list
    segment: int = 0
    line: int = 0
    unknown: list = field(default_factory=list)
    aw_cycle: int = None
    b_cycle: int = None


def read_bursts(path, times_path=None):
    """Bursts of axi_writes.txt; with axi_times.txt each one gets the reset segment it belongs to."""
    bursts = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            unknown = [index for index, p in enumerate(parts[2:]) if any(c in "xXzZ" for c in p)]
            data = [int("".join("0" if c in "xXzZ" else c for c in p), 16) for p in parts[2:]]
            burst = Burst(int(parts[0], 16), int(parts[1]), data, 0, number)
            burst.unknown = unknown
            bursts.append(burst)
    if times_path:
        segment = -1
        index = 0
        with open(times_path) as handle:
            for line in handle:
                if line.startswith("# reset") and "drops" not in line:
                    segment += 1
                elif line.strip() and not line.startswith("#"):
                    if index < len(bursts):
                        bursts[index].segment = max(segment, 0)
                        parts = line.split()
                        if len(parts) >= 6:
                            bursts[index].aw_cycle, bursts[index].b_cycle = int(parts[3]), int(parts[5])
                    index += 1
    return bursts


@dataclass
class RingStream:
    """Rebuilds the records of one queue from its bursts, in write order.

    A burst answered with an error halts the queue; the record it belongs to is written again
    from its start after the halt is cleared, so its earlier bytes are dropped when that happens.
    """

    base: int
    size: int
    start: int
    record_bytes: int
    problems: list = field(default_factory=list)
    records: list = field(default_factory=list)

    def __post_init__(self):
        self.committed = self.start % self.size if self.size else 0
        self.buffer = bytearray()
        self.errored = False
        self.ring_image = {}

    def contains(self, addr):
        return self.base <= addr < self.base + self.size

    def push(self, burst):
        offset = burst.addr - self.base
        data = words_to_bytes(burst.data)
        if offset + len(data) > self.size:
            self.problems.append(f"burst at {burst.addr:08x} ({len(burst.data)} beats) crosses the ring end")
        if (burst.addr & 0xFFF) + len(data) > 0x1000:
            self.problems.append(f"burst at {burst.addr:08x} ({len(burst.data)} beats) crosses a 4 KB boundary")
        for index, byte in enumerate(data):
            self.ring_image[(offset + index) % self.size] = byte
        if self.errored and offset == self.committed:
            self.buffer = bytearray()
            self.errored = False
        expected = (self.committed + len(self.buffer)) % self.size
        if offset != expected:
            self.problems.append(f"burst at ring offset {offset:#x}, expected {expected:#x} (line {burst.line})")
            return
        self.buffer.extend(data)
        if burst.resp != 0:
            self.errored = True
        while not self.errored and len(self.buffer) >= self.record_bytes:
            record = bytes(self.buffer[:self.record_bytes])
            del self.buffer[:self.record_bytes]
            self.records.append((self.committed, bytes_to_words(record)))
            self.committed = (self.committed + self.record_bytes) % self.size


def ring_image(base, size, start, records):
    """Byte address -> value of consecutive records written from ring offset `start`, split at the ring end."""
    image = {}
    offset = start % size
    for words in records:
        for byte in words_to_bytes(words):
            image[base + offset] = byte
            offset = (offset + 1) % size
    return image


SYMBOL_FIFO_RECORDS = 64
# A symbol reaches the FIFO within the 700-cycle update bound of its dump, so within 88 samples
SYMBOL_PUSH_SAMPLES = 88
# A symbol pushed this close before a queue stop may still wait in the FIFO when the stop lands
SYMBOL_DRAIN_SAMPLES = 200
# Entry 0 of a monitor record is offered within the record bound of its end, and 25 entries follow
MONITOR_ENTRIES = defs.MON_ENTRIES
RECORD_PUSH_SAMPLES = (defs.MON_RECORD_BOUND + 8 * defs.MON_ENTRIES) // defs.CLK_PER_SAMPLE + 2


@dataclass
class SymbolFifo:
    """Symbols and monitor records that the symbol FIFO drops while its queue is stopped or waits for ring space.

    An enabled queue writes a symbol at once when it fits the ring (the space from READ_IDX to the end
    of the last record started, plus the record, is less than RING_SIZE). Otherwise, or while the queue
    is stopped, entries collect in the FIFO until its SYMBOL_FIFO_RECORDS places are taken, and every
    later symbol is dropped. A monitor record is admitted whole when at least MONITOR_ENTRIES places
    are free at its entry 0, and is dropped whole otherwise. Waiting entries go out as soon as the
    queue is enabled or READ_IDX frees space. A symbol or record whose fate depends on timing the
    model does not follow is listed in `ambiguous`, and the case must keep such pushes apart.
    `waiting` holds the symbols still in the FIFO at the end and `records_waiting` the monitor
    records. A memory too slow to free places is not followed here.
    """

    dropped: list = field(default_factory=list)
    dropped_records: list = field(default_factory=list)
    ambiguous: list = field(default_factory=list)
    waiting: list = field(default_factory=list)
    records_waiting: list = field(default_factory=list)

    @classmethod
    def replay(cls, symbols, switches, size=0, read_writes=(), records=()):
        """symbols: dicts with sample and channel; records: the n_end of every monitor record."""
        fifo = cls()
        host = sorted([(sample, 0, "enable", value) for sample, value in switches]
                      + [(sample, 0, "read", value) for sample, value in read_writes])
        stops = [sample for sample, enable in switches if not enable]
        events = sorted(host + [(s["sample"], 1, "symbol", s) for s in symbols]
                        + [(n_end, 2, "record", n_end) for n_end in records],
                        key=lambda e: (e[0], e[1], e[3]["channel"] if e[2] == "symbol" else 0))
        symbol_windows = [(s["sample"], s["sample"] + SYMBOL_PUSH_SAMPLES) for s in symbols]
        record_windows = [(n_end, n_end + RECORD_PUSH_SAMPLES) for n_end in records]
        enabled = False
        held = []
        write_end = 0
        read_idx = 0
        previous = None

        def fits():
            return not size or (write_end - read_idx) % size + SYMBOL_BYTES < size

        def drain():
            nonlocal write_end, previous
            while enabled and held and fits():
                write_end = (write_end + SYMBOL_BYTES) % size if size else write_end
                held.pop(0)
                previous = None

        def overlaps(lo, hi, windows):
            return sum(1 for a, b in windows if a <= hi and lo <= b)

        for sample, _, kind, value in events:
            if kind == "enable":
                if value and not enabled:
                    write_end = read_idx
                enabled = bool(value)
                drain()
                continue
            if kind == "read":
                read_idx = value
                drain()
                continue
            if kind == "record":
                lo, hi = sample, sample + RECORD_PUSH_SAMPLES
                near_host = any(lo - 1 <= when <= hi + 1 for when, _, _, _ in host)
                near_stop = any(stop - SYMBOL_DRAIN_SAMPLES <= sample <= stop for stop in stops)
                # written at once only if the queue takes every entry as it comes
                straight = enabled and not held and (not size or (write_end - read_idx) % size
                                                     + MONITOR_ENTRIES * SYMBOL_BYTES < size)
                free = SYMBOL_FIFO_RECORDS - len(held)
                close = overlaps(lo - SYMBOL_PUSH_SAMPLES, hi, symbol_windows)
                if (near_host and not straight) or near_stop or \
                        (not straight and abs(free - MONITOR_ENTRIES) <= close):
                    fifo.ambiguous.append(({"sample": sample, "channel": None}, "monitor record admitted or "
                                           "dropped by timing the model does not follow"))
                if straight:
                    write_end = (write_end + MONITOR_ENTRIES * SYMBOL_BYTES) % size if size else write_end
                elif free >= MONITOR_ENTRIES:
                    held.extend({"record": sample, "index": k} for k in range(MONITOR_ENTRIES))
                    drain()
                else:
                    fifo.dropped_records.append(sample)
                continue
            symbol = value
            near_host = any(when - 1 <= sample <= when + SYMBOL_PUSH_SAMPLES + 1 for when, _, _, _ in host)
            near_stop = any(stop - SYMBOL_DRAIN_SAMPLES <= sample <= stop for stop in stops)
            straight = enabled and not held and fits()
            if (near_host and not straight) or near_stop:
                fifo.ambiguous.append((symbol, "pushed close to a queue setting"))
            elif not straight and SYMBOL_FIFO_RECORDS - len(held) <= MONITOR_ENTRIES \
                    and overlaps(sample, sample + SYMBOL_PUSH_SAMPLES, record_windows):
                fifo.ambiguous.append((symbol, "pushed close to a monitor record with the FIFO nearly full"))
            if straight:
                write_end = (write_end + SYMBOL_BYTES) % size if size else write_end
                continue
            if len(held) < SYMBOL_FIFO_RECORDS:
                held.append(symbol)
                if len(held) == SYMBOL_FIFO_RECORDS:
                    previous = symbol
                continue
            if previous is not None and sample - previous["sample"] <= SYMBOL_PUSH_SAMPLES \
                    and symbol["channel"] != previous["channel"]:
                fifo.ambiguous.append((symbol, f"pushed within {SYMBOL_PUSH_SAMPLES} samples of the symbol "
                                               "that fills the FIFO"))
            previous = None
            fifo.dropped.append(symbol)
        fifo.waiting = [entry for entry in held if "channel" in entry]
        fifo.records_waiting = sorted({entry["record"] for entry in held if "record" in entry})
        return fifo

    def keys(self):
        return {(s["sample"], s["channel"]) for s in self.dropped}

    def count_at(self, sample):
        """Drops known by `sample` (symbols and whole monitor records), or None where one may or may
        not have been counted yet."""
        if any(s["sample"] <= sample <= s["sample"] + SYMBOL_PUSH_SAMPLES + 1 for s in self.dropped):
            return None
        if any(n_end <= sample <= n_end + RECORD_PUSH_SAMPLES + 1 for n_end in self.dropped_records):
            return None
        return (sum(1 for s in self.dropped if s["sample"] < sample)
                + sum(1 for n_end in self.dropped_records if n_end < sample))

    def records_count_at(self, sample):
        """Monitor records dropped by `sample`, or None where one may or may not have been counted yet."""
        if any(n_end <= sample <= n_end + RECORD_PUSH_SAMPLES + 1 for n_end in self.dropped_records):
            return None
        return sum(1 for n_end in self.dropped_records if n_end < sample)
