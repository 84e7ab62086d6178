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


# Cycles within which the model cannot order a queue setting against a burst
QUEUE_SETTLE_CYCLES = 16


@dataclass
class QueueStart:
    """An enable written to a stopped or stopping queue, with the ring registers at that write.
    `disable` is the cycle of the next disable write, if any."""

    cycle: int
    sample: int
    base: int
    size: int
    read_idx: int
    disable: int = None


@dataclass
class QueueRings:
    """The records of one queue over all its starts, each start with its own ring.

    A disable finishes the record in progress in the old ring. An enable written before that stop
    takes effect at it, with the READ_IDX in force then, and a second disable before the stop cancels
    it. The model sees the stop only through the bursts, so it places it after the last burst of the
    record in progress and no later than that burst's response. A start offset is then any READ_IDX
    in force from that burst (or the enable, if later) to the new ring's first burst, and a disable
    close to that response makes the start ambiguous.
    """

    starts: list
    read_writes: list
    record_bytes: int
    problems: list = field(default_factory=list)
    ambiguous: list = field(default_factory=list)
    chosen: list = field(default_factory=list)

    def __post_init__(self):
        self.starts = [start for start in self.starts if start.size]
        self.index = -1
        self.stream = None
        self.streams = []
        self.last_aw = None
        self.last_b = None

    @property
    def records(self):
        return [record for stream in self.streams for record in stream.records]

    @property
    def committed(self):
        return self.stream.committed if self.stream is not None else 0

    @property
    def size(self):
        return self.stream.size if self.stream is not None else 0

    def contains(self, addr):
        if self.stream is not None and self.stream.contains(addr):
            return True
        return any(start.base <= addr < start.base + start.size for start in self.starts[self.index + 1:])

    def _read_idx_over(self, lo, hi, first):
        """READ_IDX values in force from cycle lo to hi, `first` being the one at the enable."""
        before = [value for cycle, value in self.read_writes if cycle < lo]
        return (before[-1:] or [first]) + [value for cycle, value in self.read_writes if lo <= cycle <= hi]

    def _mid_record(self):
        return self.stream is not None and len(self.stream.buffer) > 0 and not self.stream.errored

    def _next_start(self, burst):
        """Index of the start that a burst opens (the last one enabled before the burst is issued and
        not stopped or cancelled by a disable before it), or None to stay on the current ring."""
        chosen = None
        for index in range(self.index + 1, len(self.starts)):
            start = self.starts[index]
            if burst.aw_cycle is None:
                if start.base <= burst.addr < start.base + start.size:
                    return index
                continue
            if start.cycle >= burst.aw_cycle:
                break
            if start.disable is not None and start.disable + QUEUE_SETTLE_CYCLES < burst.aw_cycle:
                continue
            chosen = index
        if chosen is not None and self.last_b is not None:
            start = self.starts[chosen]
            if start.cycle <= self.last_b and start.disable is not None and \
                    start.disable <= self.last_b + QUEUE_SETTLE_CYCLES:
                self.ambiguous.append(f"enable at cycle {start.cycle} waits for the stop of the ring at "
                                      f"{self.stream.base:#x}, and the disable at cycle {start.disable} may cancel it")
        return chosen

    def owner(self, burst):
        """The RingStream that takes a burst, or None if it lies in no ring of the queue."""
        if self._mid_record():
            return self.stream
        index = self._next_start(burst)
        if index is not None and self.stream is not None and burst.aw_cycle is not None:
            # a record the queue took up just before the disable may issue its first burst after it
            previous = self.starts[self.index]
            expected = self.stream.base + self.stream.committed
            if previous.disable is not None and burst.addr == expected and \
                    burst.aw_cycle <= previous.disable + QUEUE_SETTLE_CYCLES:
                index = None
        if index is not None:
            start = self.starts[index]
            if not start.base <= burst.addr < start.base + start.size:
                index = None
        if index is None:
            return self.stream
        start = self.starts[index]
        if self.last_b is not None and self.last_b >= start.cycle:
            lo = max(start.cycle, self.last_aw if self.last_aw is not None else start.cycle)
            hi = burst.aw_cycle if burst.aw_cycle is not None else lo
            offsets = self._read_idx_over(lo, hi, start.read_idx)
        else:
            offsets = [start.read_idx]
        offset = burst.addr - start.base
        offset = offset if offset in offsets else offsets[-1]
        self.index = index
        self.stream = RingStream(start.base, start.size, offset, self.record_bytes)
        self.streams.append(self.stream)
        self.chosen.append((index, offset % start.size))
        self.last_aw = self.last_b = None
        return self.stream

    def push(self, burst):
        """Routes a burst to its ring; returns the start index that took it, or None."""
        stream = self.owner(burst)
        if stream is None or not stream.contains(burst.addr):
            return None
        before = len(stream.problems)
        stream.push(burst)
        self.problems += stream.problems[before:]
        if burst.aw_cycle is not None:
            self.last_aw = burst.aw_cycle
        if burst.b_cycle is not None:
            self.last_b = burst.b_cycle
        return self.index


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
    def replay(cls, symbols, switches, size=0, read_writes=(), records=(), starts=None):
        """symbols: dicts with sample and channel; records: the n_end of every monitor record.

        starts, when the bursts give them, are the (sample, ring size, start offset or None) at which
        each start takes effect, so an enable that waits for the queue's stop acts at the stop. Without
        them every enable in `switches` acts at its write.
        """
        fifo = cls()
        if starts is None:
            starts = [(sample, size, None) for sample, value in switches if value]
        host = sorted([(sample, 0, "enable", False) for sample, value in switches if not value]
                      + [(sample, 0, "enable", (ring, offset)) for sample, ring, offset in starts]
                      + [(sample, 0, "read", value) for sample, value in read_writes],
                      key=lambda e: (e[0], e[2], e[3] is not False))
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
                    size, offset = value
                    write_end = read_idx if offset is None else offset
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
