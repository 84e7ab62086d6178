"""Acquisition requests of one reset segment, replayed from the host log against the records in memory.

The stamp of a request and the end of its search depend on cycles, so the replay takes each stamp from
the request's record and checks it against the windows that the specification allows. Everything else
in a record (snapshot, search, peaks, handoff arithmetic, status, cache hits) comes from the model.
"""

from dataclasses import dataclass, field
import math

import numpy as np

from . import acq, defs, regs

WINDOW = regs.ACQ_WINDOW
LOG2N_MAX = 15
RECORD_BYTES = defs.ACQ_WORDS * 8
# An ended request's record reaches the master port within this many cycles when no other queue is busy
RECORD_SLACK_CYCLES = 200
# A handoff load's START takes effect as a host command answered within 290 cycles of the request
LOAD_SAMPLES = 37
# Requests held between the FIFO and the flushed requests still due a record (interface.rst, Requests)
HELD_LIMIT = 8
# Samples either side of a host access within which the model leaves an event's order open
ACCESS_SLACK = 2
# The specification gives no time for a flushed request's record, so where memory holds none the
# model allows the queue's slack after the request in progress
FLUSHED_RECORD_SAMPLES = RECORD_SLACK_CYCLES // defs.CLK_PER_SAMPLE
# Cycles either side of a logged write answer within which the engine may see the write
ABORT_SLACK_CYCLES = 2
# An abort seen up to this many cycles after the pop gives a record with stamp 0
POP_TO_START_CYCLES = 6


def offset_of(addr):
    return addr - WINDOW if WINDOW <= addr < WINDOW + 0x100 else None


@dataclass
class Pushed:
    """One push that the host log shows, with what the model makes of it."""

    seq: int
    request: acq.Request
    sample: int
    line: int
    cycle: int = None
    templates: list = None
    stamp: int = None
    start: int = None
    end_lo: int = None
    end_hi: int = None
    status: int = None
    cached: bool = None
    record: list = None
    expected: acq.Expected = None
    flushed_at: int = None
    flush_line: int = None
    leave_lo: int = None
    leave_hi: int = None
    aborted_at: int = None
    abort_line: int = None
    behind_line: int = None
    attempt: "Attempt" = None
    points: tuple = None
    result: acq.Search = None
    written: int = None
    popped_abort: bool = False


@dataclass
class Attempt:
    """A handoff that the model must decide against the target channel's state."""

    pushed: Pushed
    channel: int
    lo: int
    hi: int
    words: list
    start_sample: int
    outcomes: set = field(default_factory=set)

    @property
    def latest(self):
        """Latest sample of the load's START, which acts as a host command answered by then."""
        latest = self.hi + LOAD_SAMPLES
        if self.pushed.written is not None:
            # the record gives the load's outcome, so it is pushed after the load
            latest = min(latest, self.pushed.written // defs.CLK_PER_SAMPLE)
        return latest


@dataclass
class CacheEntry:
    tag: tuple
    region: int
    regions: int
    memory: bool


class Cache:
    """Code-FFT cache slots, tags and replacement pointer (interface.rst, code replica and cache)."""

    def __init__(self, log2n_max=LOG2N_MAX):
        self.total = 1 << (log2n_max - defs.ACQ_REGION_W)
        self.entries = []
        self.pointer = 0
        self.known = True
        self.transforms = 0

    def lookup(self, request):
        return any(entry.tag == request.tag for entry in self.entries)

    def insert(self, request):
        regions = request.size >> defs.ACQ_REGION_W
        start = (-(-self.pointer // regions) * regions) % self.total
        cover = set(range(start, start + regions))
        self.entries = [e for e in self.entries if not cover & set(range(e.region, e.region + e.regions))]
        self.entries.append(CacheEntry(request.tag, start, regions, request.memory))
        self.pointer = (start + regions) % self.total

    def drop_memory(self):
        self.entries = [e for e in self.entries if not e.memory]

    def clear(self):
        self.entries = []

    def register(self):
        occupied = memory = 0
        for entry in self.entries:
            for region in range(entry.region, entry.region + entry.regions):
                occupied |= 1 << region
                if entry.memory:
                    memory |= 1 << region
        return occupied | (memory << regs.ACACHE_MEM_LSB)


class AcqReplay:
    """Requests, refusals, records and handoff attempts of one reset segment."""

    def __init__(self, accesses, samples, memory, records, end_sample, log2n_max=LOG2N_MAX, num_engines=8,
                 record_cycles=None, stamps=None, flat_peaks=(), num_inputs=defs.MAX_INPUTS):
        self.num_inputs = num_inputs
        self.stamps = stamps or {}
        # A code whose chip spans many points has a correlation peak that falls by a fraction of a dB
        # over tens of lags. For these requests any lag whose model value lies within the tolerance of
        # the peak is taken, as the FFT's rounding decides among them.
        self.flat_peaks = set(flat_peaks)
        self.accesses = accesses
        self.samples = samples
        self.memory = memory
        self.records = records
        self.record_cycles = record_cycles or {}
        self.end_sample = end_sample
        self.log2n_max = log2n_max
        self.num_engines = num_engines
        self.pushed = []
        self.refused = []
        self.problems = []
        self.notes = []
        self.attempts = []
        # A template word reads 0, and a handoff copies 0, until it is written after reset
        self.templates = [0] * (defs.ACQ_TPL_COUNT * defs.ACQ_TPL_WORDS)
        self.template_writes = []
        self.by_seq = {}
        for offset, words in records:
            fields = acq.unpack_record(words)
            if fields["type"] != defs.REC_TYPE_ACQ:
                self.problems.append(f"record at acquisition ring offset {offset:#x} has type {fields['type']:#x}")
                continue
            if fields["sequence"] in self.by_seq:
                self.problems.append(f"two records with sequence number {fields['sequence']}")
                continue
            self.by_seq[fields["sequence"]] = (offset, words)
        self.history = [(-10, 0, 0)]

    # Host program
    def run(self):
        staging = {}
        template_addr = 0
        events = []
        for access in self.accesses:
            offset = offset_of(access.addr)
            ok = access.resp == "OKAY"
            write = access.cmd in ("W", "WE")
            if access.addr == regs.REG_MCODE_DATA_LO and write and ok and access.strb == 0xF:
                events.append(("mcode", access.sample, access))
            if offset is None:
                continue
            if write and access.strb != 0xF and ok:
                self.problems.append(f"host_log line {access.line}: partial write to the acquisition window "
                                     f"answered OKAY")
                continue
            if write and offset in acq.STAGING_OFFSETS:
                if ok:
                    staging[offset] = access.data & acq.staging_mask(offset)
            elif write and offset == regs.ACQ_TPL_ADDR:
                if ok:
                    template_addr = access.data & ((1 << defs.ACQ_TPL_ADDR_W) - 1)
            elif write and offset == regs.ACQ_TPL_DATA:
                if access.resp in ("OKAY", "SLVERR") and access.strb == 0xF:
                    self.template_writes.append((access, template_addr // defs.ACQ_TPL_WORDS))
                # a refused write leaves the word and the address alone
                if ok:
                    self.templates[template_addr] = access.data
                    template_addr = (template_addr + 1) % len(self.templates)
            elif write and offset == regs.ACQ_PUSH:
                events.append(("push", access.sample, access, acq.Request(dict(staging)), list(self.templates)))
            elif write and offset == regs.ACQ_CTRL:
                if access.resp != "OKAY":
                    self.problems.append(f"host_log line {access.line}: ACQ_CTRL write answered {access.resp}")
                events.append(("ctrl", access.sample, access))
            elif access.cmd in ("R", "RV") and ok and offset == regs.ACQ_TPL_DATA:
                expected = self.templates[template_addr]
                if access.data != expected:
                    self.problems.append(f"host_log line {access.line}: ACQ_TPL_DATA word {template_addr} read "
                                         f"{access.data:08x}, model expects {expected:08x}")
                template_addr = (template_addr + 1) % len(self.templates)
            elif access.cmd in ("R", "RV") and ok and offset in acq.STAGING_OFFSETS:
                expected = staging.get(offset, 0)
                if access.data != expected:
                    self.problems.append(f"host_log line {access.line}: acquisition register {offset:#04x} read "
                                         f"{access.data:08x}, model expects {expected:08x}")
            elif access.cmd in ("R", "RV") and ok and offset == regs.ACQ_TPL_ADDR:
                if access.data != template_addr:
                    self.problems.append(f"host_log line {access.line}: ACQ_TPL_ADDR read {access.data}, "
                                         f"model expects {template_addr}")
            events.append(("access", access.sample, access))
        self._requests(events)
        return self

    def _requests(self, events):
        seq = 0
        for event in events:
            kind = event[0]
            if kind != "push":
                continue
            _, sample, access, request, templates = event
            if access.resp not in ("OKAY", "SLVERR"):
                continue
            reason = request.refusal(0, self.log2n_max, self.num_inputs)
            if access.resp == "SLVERR":
                if reason is None:
                    # only a full FIFO or eight held requests can explain it, judged by check_fifo
                    self.refused.append((access, "FIFO full or eight held"))
                else:
                    self.refused.append((access, reason))
                continue
            if reason is not None:
                self.problems.append(f"host_log line {access.line}: push accepted, but the model refuses it ({reason})")
            pushed = Pushed(seq, request, sample, access.line, access.cycle, templates)
            self.pushed.append(pushed)
            seq += 1
        self.events = events

    # Timing and outcomes
    def resolve(self):
        """Stamps from the records, the windows of every request, flushes and aborts, the cache."""
        cache = Cache(self.log2n_max)
        ctrl = [(e[1], e[2]) for e in self.events if e[0] == "ctrl"]
        flushes = [a for _, a in ctrl if a.data >> regs.ACTRL_FLUSH & 1]
        mcode = [e[1] for e in self.events if e[0] == "mcode"]
        previous_end = (-10, -10)
        last_started = None
        # abort writes that have already aborted a request
        used = set()
        for pushed in self.pushed:
            request = pushed.request
            # an abort of the request before this one shows that request still in progress at that write
            busy_line = last_started.abort_line if last_started is not None else None
            pushed.behind_line = busy_line
            entry = self.by_seq.get(pushed.seq)
            fields = acq.unpack_record(entry[1]) if entry else None
            pushed.record = entry[1] if entry else None
            earliest = max(pushed.sample + 1, previous_end[0])
            latest = max(pushed.sample + 3, previous_end[1] + 3)
            flush = next((a for a in flushes if a.line > pushed.line), None)
            popped = None
            if fields is not None and fields["status"] == defs.ACQ_ABORTED and fields["stamp"] == 0:
                popped = self._pop_abort(pushed, ctrl, previous_end, used)
            if self._removed(pushed, flush, earliest, latest, fields, busy_line, popped is not None):
                previous_end = self._flushed(pushed, flush, earliest, previous_end, entry)
                continue
            last_started = pushed
            if popped is not None:
                used.add(popped.line)
                previous_end = self._aborted_at_pop(pushed, popped, entry)
                continue
            if request.invalid:
                pushed.status = defs.ACQ_INVALID
                pushed.expected = acq.expected_record(request, pushed.seq, defs.ACQ_INVALID)
                pushed.start = earliest
                pushed.end_lo = earliest
                pushed.end_hi = max(previous_end[1], pushed.sample) + 4
                written = self.record_cycles.get(entry[0]) if entry else None
                if written is not None:
                    pushed.end_hi = min(pushed.end_hi, written // defs.CLK_PER_SAMPLE + 1)
                pushed.leave_lo, pushed.leave_hi = earliest, pushed.end_hi
                previous_end = (pushed.end_lo, pushed.end_hi)
                continue
            if fields is None and pushed.seq in self.stamps:
                fields = {"stamp": self.stamps[pushed.seq], "status": defs.ACQ_FOUND}
            if fields is None:
                # no record: it is missing unless the request may still run at the end of the segment
                pushed.leave_lo, pushed.leave_hi = earliest, latest
                pushed.end_lo = earliest + defs.ACQ_START_LEAD + request.snapshot_samples() - 1
                pushed.end_hi = (latest + defs.ACQ_START_LEAD + request.snapshot_samples()
                                 + -(-request.search_bound_cycles() // defs.CLK_PER_SAMPLE) + 2)
                previous_end = (pushed.end_lo, pushed.end_hi)
                continue
            stamp = fields["stamp"]
            pushed.stamp = stamp
            pushed.start = stamp - defs.ACQ_START_LEAD
            pushed.leave_lo = pushed.leave_hi = pushed.start
            if stamp < pushed.sample + 1:
                self.problems.append(f"request {pushed.seq}: stamp {stamp} before its push answered at {pushed.sample}")
            if previous_end[1] < pushed.sample - 1 and stamp > pushed.sample + 3:
                self.problems.append(f"request {pushed.seq}: stamp {stamp}, but the engine was idle at its push "
                                     f"(sample {pushed.sample}), so it must lie in {pushed.sample + 1} to "
                                     f"{pushed.sample + 3}")
            if pushed.start < previous_end[0]:
                self.problems.append(f"request {pushed.seq}: started at {pushed.start}, before request "
                                     f"{pushed.seq - 1} could end ({previous_end[0]})")
            if previous_end[1] >= pushed.sample and pushed.start > previous_end[1] + 3:
                self.problems.append(f"request {pushed.seq}: started at {pushed.start}, later than request "
                                     f"{pushed.seq - 1} may end ({previous_end[1]})")
            snapshot_end = stamp + request.snapshot_samples() - 1
            pushed.end_lo = snapshot_end
            pushed.end_hi = snapshot_end + -(-request.search_bound_cycles() // defs.CLK_PER_SAMPLE) + 2
            written = self.record_cycles.get(entry[0]) if entry else None
            if written is not None:
                pushed.written = written
                if written // defs.CLK_PER_SAMPLE < snapshot_end and fields["status"] != defs.ACQ_ABORTED:
                    self.problems.append(f"request {pushed.seq}: record written at cycle {written}, before its "
                                         f"snapshot can end (sample {snapshot_end})")
                pushed.end_hi = min(pushed.end_hi, written // defs.CLK_PER_SAMPLE + 1)
            first_cycle = defs.CLK_PER_SAMPLE * pushed.start
            abort_writes = [a for s, a in ctrl
                            if a.data >> regs.ACTRL_ABORT & 1 and a.line > pushed.line and a.line not in used
                            and a.cycle >= first_cycle - ABORT_SLACK_CYCLES and s <= pushed.end_hi]
            aborts = [a.sample for a in abort_writes]
            # the pop is at most POP_TO_START_CYCLES before the earliest start, so these surely came after it
            after_pop = [a for a in abort_writes
                         if a.cycle > first_cycle + defs.CLK_PER_SAMPLE - 1 - POP_TO_START_CYCLES + ABORT_SLACK_CYCLES]
            # cache lookup at the start, insert at the end of the transform
            if cache.known:
                pushed.cached = cache.lookup(request)
            if fields["status"] == defs.ACQ_ABORTED:
                if not aborts:
                    self.problems.append(f"request {pushed.seq}: aborted, but no abort was written while it ran")
                pushed.aborted_at = aborts[0] if aborts else None
                pushed.abort_line = abort_writes[0].line if abort_writes else None
                if abort_writes:
                    used.add(abort_writes[0].line)
                pushed.status = defs.ACQ_ABORTED
                pushed.end_lo = min(pushed.end_lo, aborts[0]) if aborts else pushed.start
                pushed.end_hi = min(pushed.end_hi, (aborts[0] if aborts else pushed.end_hi)
                                    + (3 * request.size + 200) // 8 + 2)
                abort_access = [a for s, a in ctrl if s == pushed.aborted_at]
                written = getattr(pushed, "written", None)
                if abort_access and written is not None:
                    limit = abort_access[0].cycle + 3 * request.size + 200 + RECORD_SLACK_CYCLES
                    if written > limit:
                        self.problems.append(f"request {pushed.seq}: aborted record written at cycle {written}, "
                                             f"more than 3N + 200 cycles (and {RECORD_SLACK_CYCLES} for the "
                                             f"queue) after the abort at cycle {abort_access[0].cycle}")
                pushed.expected = acq.expected_record(request, pushed.seq, defs.ACQ_ABORTED, stamp)
                if not pushed.cached:
                    # whether a transform cut short or finished under an abort is kept is not specified
                    self._lose_cache(cache, pushed.start)
                previous_end = (pushed.end_lo, pushed.end_hi)
                continue
            if after_pop and after_pop[0].sample < snapshot_end:
                self.problems.append(f"request {pushed.seq}: an abort at cycle {after_pop[0].cycle} came after its pop "
                                     f"and before its snapshot ended, but its record has status {fields['status']}")
            if cache.known and not pushed.cached:
                # A memory-code write after the lookup removes the new entry if it holds a memory code,
                # whether the transform has finished or not, and that follows from the writes below. One
                # near the lookup may come before or after it, and a clear during the transform is not
                # specified for the entry being computed.
                near = [w for w in mcode if pushed.start - 1 <= w <= pushed.start + 2]
                clears = [s for s, a in ctrl if a.data >> regs.ACTRL_CACHE_CLEAR & 1 and pushed.start - 1 <= s <= snapshot_end + 1]
                if clears or near:
                    self.notes.append(f"request {pushed.seq}: cache changed at its lookup or by a clear during its "
                                      "transform, so the cache is not followed further")
                    self._lose_cache(cache, pushed.start)
                else:
                    cache.insert(request)
                    cache.transforms += 1
                    self._note_cache(cache, pushed.start)
            self._apply_cache_events(cache, mcode, ctrl, pushed.start, self._next_start(pushed))
            previous_end = (pushed.end_lo, pushed.end_hi)
        self.cache = cache

    def _removed(self, pushed, flush, earliest, latest, fields, busy_line=None, popped=False):
        """Whether a flush removed the request from the FIFO before it started.

        It did when the flush came before the request could start, or no later than an abort of the
        request before it (that request was then still in progress, and a flush written with the abort
        removes the waiting requests). It did not when the request had to start before the flush. In
        between the specification lets either happen, and the record tells which. An aborted record
        with stamp 0 that no sure flush explains may also come from an abort at the pop (popped).
        """
        seen = fields is not None and fields["status"] == defs.ACQ_ABORTED and fields["stamp"] == 0
        sure = flush is not None and (flush.sample + ACCESS_SLACK < earliest
                                      or (busy_line is not None and flush.line <= busy_line))
        possible = flush is not None and flush.sample <= latest + ACCESS_SLACK
        if seen and popped and not sure:
            return False
        if seen and not possible:
            if flush is None:
                self.problems.append(f"request {pushed.seq}: aborted with stamp 0, but neither a flush nor an abort "
                                     "near its pop followed its push")
            else:
                self.problems.append(f"request {pushed.seq}: aborted with stamp 0, but it had to start by sample "
                                     f"{latest}, before the flush at sample {flush.sample}")
            return True
        if sure and fields is not None and not seen:
            self.problems.append(f"request {pushed.seq}: the flush at sample {flush.sample} came before it could "
                                 f"start (sample {earliest}), so its record must be aborted with stamp 0, but it "
                                 f"has status {fields['status']} and stamp {fields['stamp']}")
            return True
        if seen and not sure:
            self.notes.append(f"request {pushed.seq}: it could start as the flush at sample {flush.sample} was "
                              "written, and its record says the flush removed it, which the specification allows")
        return seen or (sure and fields is None)

    def _flushed(self, pushed, flush, earliest, previous_end, entry):
        """A request that a flush removed: its record is due from the flush until it is written.

        Flushed records follow the record of the request in progress, so none is written before that
        request can end. Returns the window in which this record is written, which bounds the start of
        the next request.
        """
        removed_at = flush.sample if flush is not None else earliest
        pushed.flushed_at = removed_at
        pushed.flush_line = flush.line if flush is not None else None
        pushed.leave_lo = pushed.leave_hi = removed_at
        pushed.status = defs.ACQ_ABORTED
        pushed.expected = acq.expected_record(pushed.request, pushed.seq, defs.ACQ_ABORTED)
        pushed.end_lo = max(removed_at, previous_end[0])
        written = self.record_cycles.get(entry[0]) if entry else None
        if written is not None:
            pushed.written = written
            pushed.end_hi = written // defs.CLK_PER_SAMPLE + 1
        else:
            pushed.end_hi = max(removed_at, previous_end[1]) + FLUSHED_RECORD_SAMPLES
        return (pushed.end_lo, pushed.end_hi)

    def _pop_abort(self, pushed, ctrl, previous_end, used):
        """The abort write that can have met the pop of this request, or None.

        The pop follows the push and the previous record. An abort seen from the pop to five cycles
        after it aborts the request before it starts, so its record has stamp 0.
        """
        clk = defs.CLK_PER_SAMPLE
        pop_lo = max(pushed.cycle, clk * previous_end[0]) - ABORT_SLACK_CYCLES
        pop_hi = clk * max(pushed.sample + ACCESS_SLACK, previous_end[1] + ACCESS_SLACK) + ABORT_SLACK_CYCLES
        for _, access in ctrl:
            if not access.data >> regs.ACTRL_ABORT & 1 or access.line < pushed.line or access.line in used:
                continue
            if pop_lo <= access.cycle <= pop_hi + POP_TO_START_CYCLES - 1:
                return access
        return None

    def _aborted_at_pop(self, pushed, abort, entry):
        """A request aborted between its pop and its start: no stamp, no search, no cache change."""
        clk = defs.CLK_PER_SAMPLE
        request = pushed.request
        pushed.popped_abort = True
        pushed.status = defs.ACQ_ABORTED
        pushed.aborted_at = abort.sample
        pushed.abort_line = abort.line
        pushed.leave_lo = max(0, abort.cycle - POP_TO_START_CYCLES - ABORT_SLACK_CYCLES) // clk
        pushed.leave_hi = abort.sample
        pushed.end_lo = abort.sample
        pushed.end_hi = abort.sample + (3 * request.size + 200) // clk + 2
        pushed.expected = acq.expected_record(request, pushed.seq, defs.ACQ_ABORTED)
        written = self.record_cycles.get(entry[0]) if entry else None
        if written is not None:
            pushed.written = written
            limit = abort.cycle + 3 * request.size + 200 + RECORD_SLACK_CYCLES
            if written > limit:
                self.problems.append(f"request {pushed.seq}: aborted at its pop, but its record was written at "
                                     f"cycle {written}, more than 3N + 200 cycles (and {RECORD_SLACK_CYCLES} for "
                                     f"the queue) after the abort at cycle {abort.cycle}")
            pushed.end_hi = min(pushed.end_hi, written // clk + 1)
        self.notes.append(f"request {pushed.seq}: aborted before its start by the abort on host_log line {abort.line}")
        return (pushed.end_lo, pushed.end_hi)

    def _next_start(self, pushed):
        for other in self.pushed:
            entry = self.by_seq.get(other.seq)
            if other.seq <= pushed.seq or entry is None:
                continue
            stamp = acq.unpack_record(entry[1])["stamp"]
            if stamp:
                return stamp - defs.ACQ_START_LEAD
        return math.inf

    def _apply_cache_events(self, cache, mcode, ctrl, after, before):
        """Memory-code writes and cache clears between this request's transform and the next start."""
        if not cache.known:
            return
        for sample in mcode:
            if after < sample < before:
                if abs(sample - before) <= 2:
                    self._lose_cache(cache, sample)
                    return
                cache.drop_memory()
                self._note_cache(cache, sample)
        for sample, access in ctrl:
            if after < sample < before and access.data >> regs.ACTRL_CACHE_CLEAR & 1:
                if abs(sample - before) <= 2:
                    self._lose_cache(cache, sample)
                    return
                cache.clear()
                self._note_cache(cache, sample)

    def _lose_cache(self, cache, sample):
        """From `sample` on, the model no longer knows the cache, so its reads are not judged."""
        cache.known = False
        self._note_cache(cache, sample)

    def _note_cache(self, cache, sample):
        self.history.append((sample, cache.transforms, cache.register() if cache.known else None))

    def cache_at(self, sample):
        """(transforms, ACQ_CACHE) in force at a sample, or None near a change."""
        current = None
        for when, transforms, register in sorted(self.history, key=lambda h: h[0]):
            if abs(when - sample) <= 2:
                return None
            if when > sample:
                break
            current = (transforms, register)
        return current

    def search(self, pushed):
        """Snapshot, replica and surface of a request with its stamp, and the peak rules on them."""
        request = pushed.request
        memory = self.memory.at(pushed.start) if hasattr(self.memory, "at") else self.memory
        cond_i = self.samples.i[request.input]
        cond_q = self.samples.q[request.input]
        points = acq.resample(cond_i, cond_q, pushed.stamp, request.rate, request.quant_shift, request.points)
        pushed.points = points
        values = acq.replica(request, memory.mcode)
        power = acq.exact_surface(points[0], points[1], values, request)
        return acq.search(power, request), power

    def plan_handoffs(self):
        """Search every request with a stamp and list the handoffs the model must decide."""
        self.surfaces = {}
        for pushed in self.pushed:
            if pushed.stamp is None or pushed.status is not None:
                continue
            request = pushed.request
            try:
                result, power = self.search(pushed)
            except ValueError as error:
                self.problems.append(f"request {pushed.seq}: {error}")
                continue
            self.surfaces[pushed.seq] = power
            pushed.result = result
            status = defs.ACQ_FOUND if result.found else defs.ACQ_NOT_FOUND
            ho = None
            if result.found and request.ho_en:
                ho = acq.handoff(request, pushed.stamp, result.fine, result.shift, result.lag)
                base = defs.ACQ_TPL_WORDS * request.template
                # the guard keeps the template as it stood at the push
                template = pushed.templates[base:base + defs.ACQ_TPL_WORDS]
                words = acq.handoff_words(template, ho)
                pushed.attempt = Attempt(pushed, request.ho_channel, pushed.end_lo, pushed.end_hi, words,
                                         ho.start_sample)
                self.attempts.append(pushed.attempt)
            pushed.status = status
            pushed.expected = acq.expected_record(request, pushed.seq, status, pushed.stamp, bool(pushed.cached),
                                                  result, ho)
            if pushed.cached is None:
                pushed.expected.free = ("cached",)
        return self.attempts

    def decide(self, attempt, state_lo, state_hi, exists):
        """Outcome of a handoff from the target's state at both ends of its window."""
        outcomes = set()
        for state, when in ((state_lo, attempt.lo), (state_hi, attempt.hi)):
            if not exists:
                outcomes.add(defs.ACQ_REFUSED)
            elif state is None or state != defs.CH_IDLE:
                outcomes.add(defs.ACQ_TARGET_BUSY if state is not None else None)
                if state is None:
                    outcomes.update({defs.ACQ_TARGET_BUSY, defs.ACQ_FOUND, defs.ACQ_REFUSED})
            elif attempt.start_sample < (attempt.latest if when == attempt.hi else when) + defs.START_LEAD:
                outcomes.add(defs.ACQ_REFUSED)
            elif defs.cfg_input(attempt.words[defs.CTX_CFG]) >= self.num_inputs:
                # the host writes the idle channel's shadow, and the engine refuses the START
                outcomes.add(defs.ACQ_REFUSED)
            else:
                outcomes.add(defs.ACQ_FOUND)
        outcomes.discard(None)
        attempt.outcomes = outcomes
        return outcomes

    def finish(self):
        """Final statuses once the handoffs are decided."""
        if getattr(self, "finished", False):
            return
        self.finished = True
        for pushed in self.pushed:
            attempt = pushed.attempt
            if attempt is None:
                continue
            fields = acq.unpack_record(pushed.record) if pushed.record else None
            seen = fields["status"] if fields else None
            if len(attempt.outcomes) == 1:
                status = next(iter(attempt.outcomes))
            elif seen in attempt.outcomes:
                status = seen
                self.notes.append(f"request {pushed.seq}: handoff outcome depends on its timing; the record's "
                                  f"status {seen} is one the model allows")
            else:
                status = min(attempt.outcomes)
            pushed.status = status
            pushed.expected.fields["status"] = status

    def compare(self, end_sample, drops_allowed=0):
        """Every record against the model; returns (compared, figures)."""
        compared = 0
        figures = []
        missing = []
        self._check_order(drops_allowed)
        for pushed in self.pushed:
            if pushed.record is None:
                # a reset drops the record of the request in progress and those of flushed requests still due
                if pushed.end_hi is None or pushed.end_hi + RECORD_SLACK_CYCLES // 8 < end_sample:
                    missing.append(pushed)
                continue
            if pushed.expected is None:
                self.problems.append(f"request {pushed.seq}: the model has no expectation for its record")
                continue
            result = getattr(pushed, "result", None)
            flat = pushed.seq in self.flat_peaks and result is not None
            if flat:
                pushed.expected.free = tuple(pushed.expected.free) + ("lag",)
            diffs, values = acq.compare_record(pushed.expected, pushed.record)
            if flat:
                diffs += self._flat_lag(pushed)
            compared += 1
            if diffs:
                self.problems.append(f"request {pushed.seq} (pushed on host_log line {pushed.line}): " + "; ".join(diffs))
            if result is not None and pushed.status in (defs.ACQ_FOUND, defs.ACQ_NOT_FOUND, defs.ACQ_TARGET_BUSY,
                                                         defs.ACQ_REFUSED):
                for name, margin in (("cell", result.cell_margin_db), ("lag", result.lag_margin_db)):
                    if margin < 0.5 and not (flat and name == "lag"):
                        self.problems.append(f"request {pushed.seq}: the model's runner-up {name} is within "
                                             f"{margin:.2f} dB of the peak, so the case cannot decide it")
                if result.threshold_margin_db < 0.5:
                    self.problems.append(f"request {pushed.seq}: the peak ratio is within "
                                         f"{result.threshold_margin_db:.2f} dB of the threshold, so the case "
                                         "cannot decide it")
                figures.append((pushed.seq, values))
        if len(missing) > drops_allowed:
            for pushed in missing[drops_allowed:]:
                self.problems.append(f"request {pushed.seq} (host_log line {pushed.line}) has no record in memory")
        return compared, figures

    def _flat_lag(self, pushed, tolerance_db=0.5):
        """The record's lag on a flat peak: its model value within the tolerance of the peak."""
        lag = acq.unpack_record(pushed.record)["lag"]
        row = self.surfaces[pushed.seq][pushed.result.cell]
        if lag >= len(row) or row[lag] <= 0:
            return [f"lag {lag} lies outside the surface or on a zero"]
        error = 10 * np.log10(row[lag] / pushed.result.peak)
        if error < -tolerance_db:
            return [f"lag {lag} is {error:+.2f} dB from the model's flat peak at lag {pushed.result.lag}"]
        return []

    def _check_order(self, drops_allowed):
        """Records in the ring in sequence order, and with nothing dropped, exactly the first ones pushed.

        Requests start in FIFO order, the records of flushed requests follow the record of the request
        in progress in FIFO order (those of a later flush after those of an earlier one), and a request
        pushed after a flush starts after them. A reset drops the records still due.
        """
        order = [acq.unpack_record(words)["sequence"] for _, words in self.records
                 if acq.unpack_record(words)["type"] == defs.REC_TYPE_ACQ]
        if drops_allowed == 0:
            expected = [pushed.seq & 0xFFFF for pushed in self.pushed[:len(order)]]
            if order != expected:
                self.problems.append(f"records in ring order carry sequence numbers {order}, the model expects "
                                     f"{expected}, the first accepted pushes in order")
            return
        position = {pushed.seq & 0xFFFF: index for index, pushed in enumerate(self.pushed)}
        places = [position.get(seq, -1) for seq in order]
        if any(b <= a for a, b in zip(places, places[1:])) or -1 in places:
            self.problems.append(f"records in ring order carry sequence numbers {order}, which are not in push "
                                 "order with some dropped")

    def check_reads(self):
        """Status and counter reads of the acquisition window, where the timing leaves one answer."""
        accepted = refused = 0
        pushes = {id(event[2]) for event in self.events if event[0] == "push"}
        for access in self.accesses:
            offset = offset_of(access.addr)
            if id(access) in pushes:
                if access.resp == "OKAY":
                    accepted += 1
                elif access.resp == "SLVERR":
                    refused += 1
                continue
            if offset is None or access.cmd not in ("R", "RV") or access.resp != "OKAY":
                continue
            sample = access.sample
            if offset == regs.ACQ_NEXT_SEQ:
                self._expect(access, accepted & 0xFFFF, 0xFFFF)
            elif offset == regs.ACQ_REFUSED_COUNT:
                self._expect(access, refused)
            elif offset == regs.ACQ_DONE_COUNT:
                done_lo, done_hi = self._done_between(access)
                if not done_lo <= access.data <= done_hi:
                    self.problems.append(f"host_log line {access.line}: ACQ_DONE_COUNT {access.data} at sample "
                                         f"{sample}, model expects {done_lo}" + (f" to {done_hi}" if done_hi != done_lo else ""))
            elif offset == regs.ACQ_STATUS:
                self._check_status(access)
            elif offset in (regs.ACQ_TRANSFORM_COUNT, regs.ACQ_CACHE):
                if any(self._maybe_active(p, sample) or p.leave_lo is None
                       for p in self.pushed if p.line < access.line):
                    continue
                view = self.cache_at(sample)
                if view is None:
                    continue
                transforms, register = view
                if offset == regs.ACQ_TRANSFORM_COUNT and register is not None:
                    self._expect(access, transforms)
                elif offset == regs.ACQ_CACHE and register is not None:
                    self._expect(access, register, 0x1FFFF)

    def _check_status(self, access):
        """ACQ_STATUS: the requests waiting, and busy, stage and sequence number where they are sure."""
        sample = access.sample
        value = mask = 0
        (waiting_lo, waiting_hi), _ = self._levels(access)
        if waiting_lo == waiting_hi:
            value |= waiting_lo << regs.ASTAT_LEVEL_LSB
            mask |= ((1 << defs.ACQ_FIFO_LEVEL_W) - 1) << regs.ASTAT_LEVEL_LSB
        earlier = [p for p in self.pushed if p.line < access.line]
        running = [p for p in earlier if p.flushed_at is None and self._surely_running(p, sample)]
        stage_mask = ((1 << defs.ACQ_STAGE_W) - 1) << regs.ASTAT_STAGE_LSB
        seq_mask = 0xFFFF << regs.ASTAT_SEQ_LSB
        if running:
            pushed = running[0]
            value |= (1 << regs.ASTAT_BUSY) | ((pushed.seq & 0xFFFF) << regs.ASTAT_SEQ_LSB)
            mask |= (1 << regs.ASTAT_BUSY) | seq_mask
            if self._surely_in_snapshot(pushed, sample):
                value |= defs.ACQ_STAGE_SNAPSHOT << regs.ASTAT_STAGE_LSB
                mask |= stage_mask
        elif not any(self._maybe_active(p, sample) or p.leave_lo is None for p in earlier):
            mask |= (1 << regs.ASTAT_BUSY) | stage_mask
            # the last request's number is checked only when it was searched, since the
            # specification leaves open whether an invalid or flushed one counts
            if earlier and earlier[-1].stamp is not None:
                value |= (earlier[-1].seq & 0xFFFF) << regs.ASTAT_SEQ_LSB
                mask |= seq_mask
        if mask:
            self._expect(access, value, mask)

    def _expect(self, access, value, mask=0xFFFFFFFF):
        if (access.data ^ value) & mask:
            self.problems.append(f"host_log line {access.line}: acquisition register "
                                 f"{offset_of(access.addr):#04x} read {access.data:08x} at sample {access.sample}, "
                                 f"model expects {value:08x} under mask {mask:08x}")

    # Timing of one request: it leaves the FIFO in leave_lo to leave_hi (its start, or the flush that
    # removed it), and its record is pushed in end_lo to end_hi.
    def _surely_running(self, pushed, sample):
        return (pushed.leave_hi is not None and pushed.leave_hi + ACCESS_SLACK < sample
                and pushed.end_lo is not None and sample < pushed.end_lo - ACCESS_SLACK)

    def _surely_in_snapshot(self, pushed, sample):
        if pushed.stamp is not None:
            stamp_lo = stamp_hi = pushed.stamp
        else:
            stamp_lo, stamp_hi = pushed.leave_lo + defs.ACQ_START_LEAD, pushed.leave_hi + defs.ACQ_START_LEAD
        last = stamp_lo + pushed.request.snapshot_samples() - 1
        aborted = pushed.aborted_at is not None and pushed.aborted_at <= sample + ACCESS_SLACK
        return stamp_hi + ACCESS_SLACK < sample < last - ACCESS_SLACK and not aborted

    def _maybe_active(self, pushed, sample):
        """The request may be in progress, or its record may be being pushed, at the sample."""
        if pushed.end_hi is None or pushed.end_lo is None:
            return True
        begin = pushed.end_lo if pushed.flushed_at is not None else pushed.leave_lo
        return begin - ACCESS_SLACK <= sample <= pushed.end_hi + ACCESS_SLACK

    def _done_between(self, access):
        sure = possible = 0
        for pushed in self.pushed:
            if pushed.line >= access.line:
                continue
            if pushed.end_hi is not None and pushed.end_hi < access.sample - 1:
                sure += 1
                possible += 1
            elif pushed.end_lo is None or pushed.end_lo <= access.sample + 1:
                possible += 1
        return sure, possible

    def _levels(self, access):
        """Bounds on the requests waiting in the FIFO, and on those plus the flushed requests whose records
        are still due, when a host access is answered: ((waiting_lo, waiting_hi), (held_lo, held_hi))."""
        waiting = [0, 0]
        held = [0, 0]
        sample = access.sample
        for pushed in self.pushed:
            if pushed.line >= access.line:
                continue
            # before an abort of the request ahead of it, a request is surely still held
            behind = pushed.behind_line is not None and access.line < pushed.behind_line
            if pushed.flushed_at is not None and pushed.flush_line is not None:
                if pushed.flush_line > access.line:
                    sure_waiting = maybe_waiting = sure_held = maybe_held = True
                else:
                    sure_waiting = maybe_waiting = False
                    sure_held = pushed.end_lo > sample + ACCESS_SLACK or behind
                    maybe_held = pushed.end_hi >= sample - ACCESS_SLACK
            elif pushed.leave_lo is None:
                sure_waiting = sure_held = False
                maybe_waiting = maybe_held = True
            else:
                sure_waiting = sure_held = pushed.leave_lo > sample + ACCESS_SLACK or behind
                maybe_waiting = maybe_held = pushed.leave_hi >= sample - ACCESS_SLACK
            waiting[0] += sure_waiting
            waiting[1] += maybe_waiting
            held[0] += sure_held
            held[1] += maybe_held
        return tuple(waiting), tuple(held)

    def check_templates(self):
        """Every ACQ_TPL_DATA write's answer against the template guards (interface.rst, acquisition window).

        A request with HO_EN set guards its template from its push until its record is pushed, or
        until a flush removes it. The record's push is known only within the request's end window.
        """
        for access, template in self.template_writes:
            sure = possible = None
            for pushed in self.pushed:
                request = pushed.request
                if not request.ho_en or request.template != template or pushed.line > access.line:
                    continue
                if pushed.flush_line is not None:
                    guarded = access.line < pushed.flush_line
                    if guarded:
                        sure = sure or pushed
                        possible = possible or pushed
                    continue
                if pushed.end_lo is None or access.sample < pushed.end_lo - ACCESS_SLACK:
                    sure = sure or pushed
                if pushed.end_hi is None or access.sample <= pushed.end_hi + ACCESS_SLACK:
                    possible = possible or pushed
            if access.resp == "OKAY" and sure is not None:
                self.problems.append(f"host_log line {access.line}: write to template {template} answered OKAY, but "
                                     f"request {sure.seq} (pushed on line {sure.line}) names it with HO_EN set and "
                                     "has no record yet")
            elif access.resp == "SLVERR" and possible is None:
                self.problems.append(f"host_log line {access.line}: write to template {template} answered SLVERR, but "
                                     "no request that names it with HO_EN set waits or is in progress")

    def check_fifo(self):
        """Every push's answer against the requests held when it was written (interface.rst, Requests).

        A push is refused with four requests waiting, or with eight held between the FIFO and the
        flushed requests still due a record. Refusals for a field are judged when the pushes are read.
        """
        for event in self.events:
            if event[0] != "push":
                continue
            access, request = event[2], event[3]
            if access.resp not in ("OKAY", "SLVERR") or request.refusal(0, self.log2n_max, self.num_inputs) is not None:
                continue
            (waiting_lo, waiting_hi), (held_lo, held_hi) = self._levels(access)
            if access.resp == "SLVERR":
                if waiting_hi < defs.ACQ_FIFO_DEPTH and held_hi < HELD_LIMIT:
                    self.problems.append(f"host_log line {access.line}: push refused, but at most {waiting_hi} "
                                         f"requests wait in the FIFO and at most {held_hi} are held with the "
                                         "flushed ones still due a record")
            elif waiting_lo >= defs.ACQ_FIFO_DEPTH:
                self.problems.append(f"host_log line {access.line}: push accepted with {waiting_lo} requests "
                                     "waiting")
            elif held_lo >= HELD_LIMIT:
                self.problems.append(f"host_log line {access.line}: push accepted with {held_lo} requests held "
                                     f"between the FIFO ({waiting_lo} waiting) and the flushed ones still due a "
                                     f"record, at the limit of {HELD_LIMIT}")
