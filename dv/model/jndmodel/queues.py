"""Queue halts, Q_STATUS and WRITE_IDX, followed from the bursts in memory and the host's queue writes."""

from dataclasses import dataclass, field, replace

from . import defs, regs

# Cycles between a B handshake or a host write and the register value it moves, either way
SETTLE_CYCLES = 16


@dataclass
class QueueTrack:
    """What Q_STATUS and WRITE_IDX hold over time, as (cycle, halted, bresp, write_idx) steps.

    A burst answered with anything but OKAY halts the queue and WRITE_IDX stays on the start of the
    record it belongs to. Responses after the halt are ignored, and so are the bursts issued before a
    clear, which the queue only waits for. The first burst after the clear must start that record again.
    """

    queue: int
    record_bytes: int
    steps: list = field(default_factory=list)
    problems: list = field(default_factory=list)
    halts: int = 0

    def at(self, cycle):
        """State in force at `cycle`, or None if a step lies within SETTLE_CYCLES of it or the model
        does not know it there."""
        if any(abs(step[0] - cycle) <= SETTLE_CYCLES for step in self.steps[1:]):
            return None
        state = self.steps[0]
        for step in self.steps:
            if step[0] <= cycle:
                state = step
        return None if state[1] is None else state

    @classmethod
    def replay(cls, q, config, bursts, accesses, record_bytes):
        track = cls(q, record_bytes)
        ctrl = regs.queue(q, regs.Q_CTRL)
        if not config.starts:
            config = _with_starts(q, config, accesses)
        rings, owner, times = route(config, bursts, record_bytes)
        events = [(b.b_cycle, 1, "burst", b) for b in bursts if id(b) in owner]
        events += [(a.cycle, 0, "host", a) for a in accesses
                   if a.cmd in ("W", "WE") and a.resp == "OKAY" and a.addr == ctrl]
        for cycle, offset, enabled, _ in times:
            # WRITE_IDX is unknown from an enable that waits for the stop until the stop
            if cycle != enabled:
                events.append((enabled, 0, "unknown", cycle))
            events.append((cycle, 2, "start", offset))
        events.sort(key=lambda e: (e[0], e[1]))
        halted, bresp = False, 0
        committed = written = 0
        resume_after = None
        unknown_until = None
        track.steps.append((-1, False, 0, 0))

        def note(cycle):
            if unknown_until is not None and (unknown_until is True or cycle < unknown_until):
                track.steps.append((cycle, None, None, None))
            else:
                track.steps.append((cycle, halted, bresp, committed))

        for cycle, _, kind, item in events:
            if kind == "unknown":
                unknown_until = item
                note(cycle)
                continue
            if kind == "start":
                # a start whose offset no burst shows leaves WRITE_IDX unknown until the next one
                unknown_until = None if item is not None else True
                committed, written = (item if item is not None else 0), 0
                note(cycle)
                continue
            if kind == "host":
                if item.data & (1 << regs.QCTRL_CLEAR) and halted:
                    halted = False
                    resume_after = cycle
                note(cycle)
                continue
            burst = item
            start = owner[id(burst)]
            if halted or (resume_after is not None and burst.aw_cycle <= resume_after):
                continue
            offset = burst.addr - start.base
            if resume_after is not None and offset != committed:
                track.problems.append(f"queue {q}: first burst after the clear at ring offset {offset:#x}, "
                                      f"expected the failed record at {committed:#x}")
            resume_after = None
            if burst.resp != 0:
                halted, bresp, written = True, burst.resp, 0
                track.halts += 1
                note(cycle)
                continue
            written += 8 * len(burst.data)
            if written >= record_bytes:
                committed = (committed + written // record_bytes * record_bytes) % start.size
                written %= record_bytes
                note(cycle)
        return track


def _with_starts(q, config, accesses):
    """A copy of a queue setting given only as one ring, with the starts of the host's Q_CTRL writes."""
    from .meas import QueueStart
    copy = replace(config, starts=[], read_cycles=[])
    enabled = False
    read_idx = 0
    for access in accesses:
        if access.cmd not in ("W", "WE") or access.resp != "OKAY":
            continue
        if access.addr == regs.queue(q, regs.Q_READ_IDX):
            read_idx = access.data
            copy.read_cycles.append((access.cycle, read_idx))
        elif access.addr == regs.queue(q, regs.Q_CTRL):
            enable = bool(access.data & (1 << regs.QCTRL_ENABLE))
            if enable and not enabled:
                copy.starts.append(QueueStart(access.cycle, access.sample, config.base, config.size, read_idx))
            elif enabled and not enable:
                copy.starts[-1].disable = access.cycle
            enabled = enable
    return copy


def route(config, bursts, record_bytes):
    """The queue's rings over its answered bursts, the start that owns each burst (by id), and the
    starts that take effect as (cycle, start offset or None, enable cycle, QueueStart).

    An enable written while the ring before it still has a response to come waits for the stop at
    the record boundary, which the model places at that ring's last response, and a disable before
    then cancels it. The offset of such a start is known only from the first burst of its ring.
    """
    rings = config.rings(record_bytes)
    owner = {}
    last_response = {}
    for burst in bursts:
        if burst.b_cycle is None or not rings.contains(burst.addr):
            continue
        index = rings.push(burst)
        if index is not None:
            owner[id(burst)] = rings.starts[index]
            last_response[index] = max(last_response.get(index, -1), burst.b_cycle)
    chosen = dict(rings.chosen)
    times = []
    running = None
    for index, start in enumerate(rings.starts):
        stop = last_response.get(running, -1) if running is not None else -1
        if stop >= start.cycle:
            if index not in chosen and start.disable is not None and start.disable <= stop:
                continue
            times.append((stop, chosen.get(index), start.cycle, start))
        else:
            times.append((start.cycle, chosen.get(index, start.read_idx), start.cycle, start))
        running = index
    return rings, owner, times


def check_reads(accesses, queues, bursts, record_sizes):
    """Problems and notes from the Q_STATUS and WRITE_IDX reads of the queues that have bursts in memory."""
    problems, notes = [], []
    for q, record_bytes in record_sizes.items():
        config = queues[q]
        track = QueueTrack.replay(q, config, bursts, accesses, record_bytes)
        problems += track.problems
        status_addr = regs.queue(q, regs.Q_STATUS)
        index_addr = regs.queue(q, regs.Q_WRITE_IDX)
        judged = 0
        for access in accesses:
            if access.cmd not in ("R", "RV") or access.resp != "OKAY" or access.addr not in (status_addr, index_addr):
                continue
            state = track.at(access.cycle)
            if state is None:
                notes.append(f"queue {q}: read of {access.addr:04x} at cycle {access.cycle} is too close to a "
                             "halt, clear or record to judge")
                continue
            _, halted, bresp, committed = state
            if access.addr == status_addr:
                expected = (int(halted) << regs.QSTAT_HALTED) | (bresp << regs.QSTAT_BRESP_LSB)
                mask = (1 << regs.QSTAT_HALTED) | (3 << regs.QSTAT_BRESP_LSB)
            else:
                expected, mask = committed, 0xFFFFFFFF
            judged += 1
            if (access.data ^ expected) & mask:
                problems.append(f"host_log line {access.line}: queue {q} read {access.addr:04x} gave "
                                f"{access.data:08x} at cycle {access.cycle}, model expects {expected:08x} "
                                f"under mask {mask:08x}")
        if track.halts or judged:
            notes.append(f"queue {q}: {track.halts} halts, {judged} status and index reads judged")
    return problems, notes


def record_sizes(monitor_entries=False):
    """Record size of each queue. Monitor entries make the symbol queue's index unpredictable here."""
    from .acqrun import RECORD_BYTES
    from .meas import SET_BYTES, SYMBOL_BYTES
    sizes = {0: SET_BYTES, defs.Q_ACQ: RECORD_BYTES}
    if not monitor_entries:
        sizes[defs.Q_SYM] = SYMBOL_BYTES
    return sizes
