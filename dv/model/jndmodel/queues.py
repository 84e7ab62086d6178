"""Queue halts, Q_STATUS and WRITE_IDX, followed from the bursts in memory and the host's queue writes."""

from dataclasses import dataclass, field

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
        """State in force at `cycle`, or None if a step lies within SETTLE_CYCLES of it."""
        if any(abs(step[0] - cycle) <= SETTLE_CYCLES for step in self.steps[1:]):
            return None
        state = self.steps[0]
        for step in self.steps:
            if step[0] <= cycle:
                state = step
        return state

    @classmethod
    def replay(cls, q, config, bursts, accesses, record_bytes):
        track = cls(q, record_bytes)
        ctrl = regs.queue(q, regs.Q_CTRL)
        read_idx_addr = regs.queue(q, regs.Q_READ_IDX)
        events = [(b.b_cycle, 1, "burst", b) for b in bursts
                  if b.b_cycle is not None and config.size and config.base <= b.addr < config.base + config.size]
        events += [(a.cycle, 0, "host", a) for a in accesses
                   if a.cmd in ("W", "WE") and a.resp == "OKAY" and a.addr in (ctrl, read_idx_addr)]
        events.sort(key=lambda e: (e[0], e[1]))
        halted, bresp, enabled = False, 0, False
        read_idx = committed = written = 0
        resume_after = None
        track.steps.append((-1, False, 0, 0))
        for cycle, _, kind, item in events:
            if kind == "host":
                if item.addr == read_idx_addr:
                    read_idx = item.data
                    continue
                if item.data & (1 << regs.QCTRL_ENABLE) and not enabled:
                    committed, written = read_idx, 0
                enabled = bool(item.data & (1 << regs.QCTRL_ENABLE))
                if item.data & (1 << regs.QCTRL_CLEAR) and halted:
                    halted = False
                    resume_after = cycle
                track.steps.append((cycle, halted, bresp, committed))
                continue
            burst = item
            if halted or (resume_after is not None and burst.aw_cycle <= resume_after):
                continue
            offset = burst.addr - config.base
            if resume_after is not None and offset != committed:
                track.problems.append(f"queue {q}: first burst after the clear at ring offset {offset:#x}, "
                                      f"expected the failed record at {committed:#x}")
            resume_after = None
            if burst.resp != 0:
                halted, bresp, written = True, burst.resp, 0
                track.halts += 1
                track.steps.append((cycle, halted, bresp, committed))
                continue
            written += 8 * len(burst.data)
            if written >= record_bytes:
                committed = (committed + written // record_bytes * record_bytes) % config.size
                written %= record_bytes
                track.steps.append((cycle, halted, bresp, committed))
        return track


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
