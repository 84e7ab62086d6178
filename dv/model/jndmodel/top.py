"""Whole-block replay of a test case: stimulus files and the testbench's host log in, records out.

replay(case_dir) reads fe0..fe5.txt, params.txt and host_log.txt (and the time marks of
params.txt), rebuilds what the host programmed, and runs conditioning, channels, the loop and
the measurement epochs on the sample grid of every reset segment. The result holds the expected
measurement record sets, symbols, queue settings and the model's view of every command.
"""

from dataclasses import dataclass, field
import math
import os

import numpy as np

from . import acqrun, defs, queues, regs
from .codeless import Monitor, check_reads, monitor_writes
from .codes import CodeCache, CodeMemory, TimedMemory
from .blanker import BlankerWrite
from .cond import CondSamples, CondSetting, FeInput, condition, front_chain, read_fe
from .engine import ChannelSim, Command, TapRecord
from .hostreads import ReadModel
from .meas import RECORD_PUSH_SAMPLES, SYMBOL_BYTES, SYMBOL_PUSH_SAMPLES, QueueRings, QueueStart, RecordSet, SymbolFifo
from .notch import NotchWrite

COND_APPLY_DELAY = 2
FRONT_APPLY_DELAY = 2
# Samples by which the strobe status and its events may follow the strobe
STROBE_STATUS_LAG = 6
EPOCH_ARM_DELAY = 2
EPOCH_PAST_LEAD = 24
EPOCH_PERIOD_MIN = 4096


def read_params(path):
    params = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            params[parts[0]] = parts[1:]
    return params


def param_int(params, key, default=0):
    values = params.get(key)
    return int(values[0], 0) if values else default


def absent_input(count):
    """An input that never strobes: every period missing."""
    return FeInput(np.full(count, ord("M"), dtype=np.uint8), np.zeros(count, dtype=np.int64),
                   np.zeros(count, dtype=np.int64))


def case_inputs(case_dir, params):
    """The build's input count, the strobe phases of all six inputs and their sample files.

    Inputs that the build does not have, and inputs 4 and 5 of a case written without their
    files, never strobe.
    """
    num_inputs = param_int(params, "num_inputs", defs.MAX_INPUTS)
    if num_inputs not in defs.BUILD_INPUTS:
        raise ValueError(f"params.txt: num_inputs {num_inputs}, a build has 4 or 6")
    phases = [param_int(params, f"phase{k}", 0) & 7 for k in range(defs.MAX_INPUTS)]
    fes = []
    for k in range(defs.MAX_INPUTS):
        path = os.path.join(case_dir, f"fe{k}.txt")
        if k < num_inputs and (k < defs.LOW_INPUTS or os.path.exists(path)):
            fes.append(read_fe(path))
        else:
            fes.append(None)
    count = max(len(fe) for fe in fes if fe is not None)
    fes = [absent_input(count) if fe is None else fe for fe in fes]
    return num_inputs, phases, fes


@dataclass
class Access:
    cmd: str
    addr: int
    data: int
    resp: str
    cycle: int
    sample: int
    strb: int = 0xF
    line: int = 0


@dataclass
class Segment:
    """Host accesses between two resets. release: absolute cycle of cycle 0 of the segment."""

    release: int
    accesses: list = field(default_factory=list)
    end_cycle: int = None


def read_host_log(path):
    segments = [Segment(0)]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            cmd = parts[0]
            if cmd == "RESET":
                segments[-1].end_cycle = int(parts[4])
                continue
            if cmd == "RELEASE":
                segments.append(Segment(int(parts[2], 16)))
                continue
            strb = int(parts[6], 16) if len(parts) > 6 else 0xF
            segments[-1].accesses.append(Access(cmd, int(parts[1], 16), int(parts[2], 16), parts[3], int(parts[4]),
                                                int(parts[5]), strb, number))
    return segments


def mark_rises(params, segments):
    """Rising edges of the time mark on the front-end timeline, in order.

    time_mark gives them on that timeline, and time_mark_release as (period, cycle, width) on a
    reset period's own cycle count. The marks of time_mark_reset are high when their reset ends,
    so they rise in no period and are left out.
    """
    rises = [float(v) for v in params.get("time_mark", [])]
    values = [float(v) for v in params.get("time_mark_release", [])]
    for index in range(0, len(values) - 2, 3):
        period = int(values[index])
        if period < len(segments):
            rises.append(segments[period].release + values[index + 1])
    return sorted(rises)


@dataclass
class QueueConfig:
    base: int = 0
    size: int = 0
    read_idx: int = 0
    enabled: bool = False
    start: int = None
    enabled_at: int = None
    switches: list = field(default_factory=list)
    read_writes: list = field(default_factory=list)
    read_cycles: list = field(default_factory=list)
    starts: list = field(default_factory=list)

    def rings(self, record_bytes):
        return QueueRings(self.starts, self.read_cycles, record_bytes)


@dataclass
class SegmentResult:
    release: int
    end_sample: int
    record_sets: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    queues: list = field(default_factory=list)
    channels: dict = field(default_factory=dict)
    problems: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    epoch_samples: list = field(default_factory=list)
    samples: object = None
    traces: list = field(default_factory=list)
    host: object = None
    monitor: object = None
    acq: object = None
    acq_compared: int = 0
    acq_figures: list = field(default_factory=list)
    symbol_fifo: object = None


@dataclass
class Expected:
    segments: list
    params: dict
    host_segments: list = field(default_factory=list)
    num_inputs: int = defs.MAX_INPUTS


class HostState:
    """What the host programmed, replayed access by access (only OKAY writes change state)."""

    def __init__(self):
        self.shadow = [[None] * (defs.CTX_RESTART_LAST + 1) for _ in range(defs.NUM_CHANNELS)]
        self.memory = CodeMemory()
        self.mcode_addr = 0
        self.mcode_hi = 0
        self.scode_addr = 0
        self.scode_hi = 0
        self.cond = [[CondSetting(0)] for _ in range(defs.MAX_INPUTS)]
        self.cond_ctrl = [0] * defs.MAX_INPUTS
        self.blanker_writes = [[] for _ in range(defs.MAX_INPUTS)]
        self.notch_writes = [[] for _ in range(defs.MAX_INPUTS)]
        self.nco_rate = [0] * defs.MAX_INPUTS
        self.epoch_start = 0
        self.epoch_period = 0
        self.epoch_arms = []
        self.queues = [QueueConfig() for _ in range(defs.NUM_QUEUES)]
        self.profiles = [[0] * regs.PROF_WORDS for _ in range(defs.NUM_PROFILES)]
        self.profile_writes = []
        self.commands = {}
        self.shadow_refusals = []
        self.shadow_writes = []
        self.partial_accepted = []
        self.memory_log = []

    def apply(self, access):
        addr, data, m = access.addr, access.data, access.sample
        ok = access.resp == "OKAY"
        write = access.cmd in ("W", "WE")
        if not write:
            return
        if addr == regs.REG_CH_CMD:
            if access.resp not in ("OKAY", "SLVERR") or access.strb != 0xF:
                if access.strb != 0xF and access.resp == "OKAY":
                    self.partial_accepted.append(access)
                return
            ch = (data >> regs.CMD_CH_LSB) & 0x3F
            op = (data >> regs.CMD_OP_LSB) & 7
            words = [0 if w is None else w for w in self.shadow[ch]]
            self.commands.setdefault(ch, []).append((Command(m, op, words), access))
            return
        if regs.CH_BASE <= addr < regs.CH_WINDOW_END:
            ch = (addr - regs.CH_BASE) // regs.CH_STRIDE
            word = (addr - regs.CH_BASE) % regs.CH_STRIDE // 4
            if word <= defs.CTX_RESTART_LAST:
                if ok:
                    self.shadow[ch][word] = data
                    self.shadow_writes.append((ch, access))
                elif access.strb == 0xF:
                    self.shadow_refusals.append((ch, access))
            return
        if not ok:
            return
        full = access.strb == 0xF
        for k in range(defs.MAX_INPUTS):
            if addr == regs.cond(k, regs.COND_CTRL):
                self.cond_ctrl[k] = _merge(self.cond_ctrl[k], data, access.strb) & regs.COND_CTRL_MASK
                self.cond[k].append(CondSetting(m + COND_APPLY_DELAY, self.cond_ctrl[k], self.nco_rate[k]))
            elif addr == regs.cond(k, regs.COND_NCO_RATE):
                self.nco_rate[k] = _merge(self.nco_rate[k], data, access.strb)
                self.cond[k].append(CondSetting(m + COND_APPLY_DELAY, self.cond_ctrl[k], self.nco_rate[k]))
        slice_offset = addr % regs.BLANK_STRIDE
        if full and regs.BLANKER_WINDOW <= addr < regs.BLANKER_WINDOW + regs.BLANK_STRIDE * defs.MAX_INPUTS:
            k = (addr - regs.BLANKER_WINDOW) // regs.BLANK_STRIDE
            self.blanker_writes[k].append(BlankerWrite(m + FRONT_APPLY_DELAY, slice_offset, data))
        elif full and regs.NOTCH_WINDOW <= addr < regs.NOTCH_WINDOW + regs.NOTCH_STRIDE * defs.MAX_INPUTS:
            k = (addr - regs.NOTCH_WINDOW) // regs.NOTCH_STRIDE
            if slice_offset < regs.NOTCH_SECTION_STRIDE * defs.NOTCH_SECTIONS:
                section = slice_offset // regs.NOTCH_SECTION_STRIDE
                freq = slice_offset % regs.NOTCH_SECTION_STRIDE == regs.NOTCH0_FREQ
                self.notch_writes[k].append(NotchWrite(m + FRONT_APPLY_DELAY, section, freq, data))
        if addr == regs.REG_MCODE_ADDR:
            self.mcode_addr = data & (defs.MCODE_DEPTH - 1)
        elif addr == regs.REG_MCODE_DATA_HI and full:
            self.mcode_hi = data
        elif addr == regs.REG_MCODE_DATA_LO and full:
            self.memory.mcode[self.mcode_addr] = (self.mcode_hi << 32) | data
            self.memory_log.append((m, "M", self.mcode_addr, self.memory.mcode[self.mcode_addr]))
            self.mcode_addr = (self.mcode_addr + 1) % defs.MCODE_DEPTH
        elif addr == regs.REG_SCODE_ADDR:
            self.scode_addr = data & (defs.SCODE_DEPTH - 1)
        elif addr == regs.REG_SCODE_DATA_HI and full:
            self.scode_hi = data
        elif addr == regs.REG_SCODE_DATA_LO and full:
            self.memory.scode[self.scode_addr] = (self.scode_hi << 32) | data
            self.memory_log.append((m, "S", self.scode_addr, self.memory.scode[self.scode_addr]))
            self.scode_addr = (self.scode_addr + 1) % defs.SCODE_DEPTH
        elif addr == regs.REG_EPOCH_START_LO:
            self.epoch_start = (self.epoch_start & ~0xFFFFFFFF) | _merge(self.epoch_start & 0xFFFFFFFF, data, access.strb)
        elif addr == regs.REG_EPOCH_START_HI:
            self.epoch_start = (self.epoch_start & 0xFFFFFFFF) | (_merge(self.epoch_start >> 32, data, access.strb) << 32)
        elif addr == regs.REG_EPOCH_PERIOD:
            self.epoch_period = _merge(self.epoch_period, data, access.strb)
        elif addr == regs.REG_EPOCH_CTRL:
            self.epoch_arms.append((m, _merge(0, data, access.strb) & 1, self.epoch_start, self.epoch_period))
        elif regs.PROF_BASE <= addr < regs.PROF_BASE + regs.PROF_STRIDE * defs.NUM_PROFILES:
            profile = (addr - regs.PROF_BASE) // regs.PROF_STRIDE
            word = (addr - regs.PROF_BASE) % regs.PROF_STRIDE // 4
            if word < regs.PROF_WORDS:
                self.profiles[profile][word] = _merge(self.profiles[profile][word], data, access.strb)
                self.profile_writes.append((m, profile, word, self.profiles[profile][word]))
        for q in range(defs.NUM_QUEUES):
            queue = self.queues[q]
            if addr == regs.queue(q, regs.Q_RING_BASE):
                queue.base = _merge(queue.base, data, access.strb) & ~7
            elif addr == regs.queue(q, regs.Q_RING_SIZE):
                queue.size = _merge(queue.size, data, access.strb)
            elif addr == regs.queue(q, regs.Q_READ_IDX):
                queue.read_idx = _merge(queue.read_idx, data, access.strb)
                queue.read_writes.append((m, queue.read_idx))
                queue.read_cycles.append((access.cycle, queue.read_idx))
            elif addr == regs.queue(q, regs.Q_CTRL):
                enable = bool(data & 1)
                if enable and not queue.enabled:
                    queue.start = queue.read_idx
                    queue.enabled_at = m
                    queue.starts.append(QueueStart(access.cycle, m, queue.base, queue.size, queue.read_idx))
                if not enable and queue.enabled and queue.starts:
                    queue.starts[-1].disable = access.cycle
                if enable != queue.enabled:
                    queue.switches.append((m, enable))
                queue.enabled = enable


def absent_window(addr, num_inputs):
    """True for an address in a window of an input that the build does not have, or past the
    slices of six inputs in the blanker and notch windows: these are unmapped."""
    cond_end = regs.COND_BASE + regs.COND_STRIDE * defs.MAX_INPUTS
    cond_present = regs.COND_BASE + regs.COND_STRIDE * num_inputs
    if cond_present <= addr < cond_end:
        return True
    for window, stride in ((regs.BLANKER_WINDOW, regs.BLANK_STRIDE), (regs.NOTCH_WINDOW, regs.NOTCH_STRIDE)):
        if window + stride * num_inputs <= addr < window + WINDOW_BYTES:
            return True
    return False


WINDOW_BYTES = 0x100


def _merge(old, data, strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask & 0xFFFFFFFF) | (data & mask)


def epoch_schedule(arms, end, notes):
    """Epoch samples from the EPOCH_CTRL writes (interface.rst, time base registers)."""
    samples = []
    for index, (m, enable, start, period) in enumerate(arms):
        if not enable:
            continue
        # the next EPOCH_CTRL write ends this schedule after its own sample m, whatever its phase
        limit = arms[index + 1][0] + 1 if index + 1 < len(arms) else end
        period = max(period, EPOCH_PERIOD_MIN)
        sample = start
        if sample < m + EPOCH_ARM_DELAY:
            # A start already past skips to the first grid point after m + EPOCH_PAST_LEAD
            first = m + EPOCH_PAST_LEAD + 1
            sample += -(-(first - sample) // period) * period
        samples.extend(range(sample, min(limit, end), period))
    return sorted(set(samples))


def segment_samples(fes, phases, release, end_sample, settings, blanker_writes=None, notch_writes=None, exact=True):
    """Correlator samples of one reset segment, with each input's lines mapped to its sample periods.

    The conditioning, blanker and notch of every input run from the reset on. exact=False runs
    the floating-point blanker. Returns the samples, the inputs' lines, their strobe phases and
    the ChainTrace of every input.
    """
    per_input = []
    seg_phases = []
    chains = []
    traces = []
    for k, fe in enumerate(fes):
        shift = (phases[k] - release) // defs.CLK_PER_SAMPLE
        seg_phases.append((phases[k] - release) % defs.CLK_PER_SAMPLE)
        first_line = -shift
        lo = max(first_line, 0)
        sub = FeInput(fe.kind[lo:], fe.i[lo:], fe.q[lo:])
        pad = lo - first_line
        if pad:
            sub = FeInput(np.concatenate([np.full(pad, ord("M"), dtype=np.uint8), sub.kind]),
                          np.concatenate([np.zeros(pad, dtype=np.int64), sub.i]),
                          np.concatenate([np.zeros(pad, dtype=np.int64), sub.q]))
        per_input.append(sub)
        chain, trace = front_chain(condition(sub, settings[k], end_sample), end_sample,
                                   blanker_writes[k] if blanker_writes else (), notch_writes[k] if notch_writes else (),
                                   exact=exact)
        chains.append(chain)
        traces.append(trace)
    return CondSamples.from_chain(chains), per_input, seg_phases, traces


def replay(case_dir, host_log=None, loop_factory=None, num_engines=None, exact_blanker=True, bursts=None,
           acq_stamps=None):
    """Expected results of a case. loop_factory(channel, profiles) -> loop callable or None.

    exact_blanker=False replaces the bit-accurate blankers by the floating-point reference.
    bursts (from meas.read_bursts) give the acquisition records, whose stamps the acquisition replay needs.
    acq_stamps (segment -> {sequence: stamp}) stand in for records that are not in memory.
    """
    params = read_params(os.path.join(case_dir, "params.txt"))
    total_samples = param_int(params, "samples", 0)
    run_end = os.path.join(case_dir, "run_end.txt")
    if os.path.exists(run_end):
        # a run that stops with its host program ends before the stimulus does
        with open(run_end) as handle:
            total_samples = min(total_samples, int(handle.read().split()[0]) // defs.CLK_PER_SAMPLE)
    num_inputs, phases, fes = case_inputs(case_dir, params)
    engines = num_engines or param_int(params, "num_engines", defs.MAX_ENGINES)
    codeless = bool(param_int(params, "codeless", 1))
    memory_drops = bool(param_int(params, "memory_drops", 0))
    # acquisition requests whose peak is flat over several lags, by sequence number
    flat_peaks = {int(value) for value in params.get("acq_flat_peak", [])}
    segments = read_host_log(host_log or os.path.join(case_dir, "host_log.txt"))
    marks = mark_rises(params, segments)
    if loop_factory is None:
        from . import loop as loop_module
        loop_factory = getattr(loop_module, "factory", None)
    results = []
    for number, segment in enumerate(segments):
        if segment.end_cycle is not None:
            end_sample = max(segment.end_cycle, 0) // defs.CLK_PER_SAMPLE
        else:
            end_sample = max(total_samples - segment.release // defs.CLK_PER_SAMPLE, 0)
        seg_bursts = [b for b in (bursts or []) if b.segment == number]
        stamps = (acq_stamps or {}).get(number)
        results.append(_replay_segment(segment, fes, phases, marks, end_sample, engines, loop_factory, exact_blanker,
                                       codeless, seg_bursts, stamps, memory_drops, flat_peaks, num_inputs))
    return Expected(results, params, segments, num_inputs)


def acq_records(queue, seg_bursts):
    """Acquisition records in the queue 2 ring, in write order, and the response cycle of each one's last burst."""
    if not queue.starts:
        return [], {}
    stream = queue.rings(acqrun.RECORD_BYTES)
    cycles = {}
    for burst in seg_bursts:
        if stream.contains(burst.addr):
            before = len(stream.records)
            stream.push(burst)
            for offset, _ in stream.records[before:]:
                cycles[offset] = burst
    return stream.records, cycles


def _replay_acquisition(segment, host, samples, memory, end_sample, engines, seg_bursts, result, stamps=None,
                        flat_peaks=(), num_inputs=defs.MAX_INPUTS):
    records, completing = acq_records(host.queues[defs.Q_ACQ], seg_bursts)
    pushes = [a for a in segment.accesses if a.addr == regs.ACQ_WINDOW + regs.ACQ_PUSH]
    if not pushes and not records:
        return None
    cycles = {offset: burst.aw_cycle for offset, burst in completing.items() if burst.aw_cycle is not None}
    run = acqrun.AcqReplay(segment.accesses, samples, memory, records, end_sample, num_engines=engines,
                           stamps=stamps, record_cycles=cycles, flat_peaks=flat_peaks, num_inputs=num_inputs).run()
    run.resolve()
    run.plan_handoffs()
    result.acq = run
    return run


def _handoff_commands(run, ch, plan, samples, memory, cache, engines, end_sample, num_inputs=defs.MAX_INPUTS):
    """START commands of the handoffs to one channel that the model decides are made."""
    extra = []
    if run is None:
        return extra
    for attempt in [a for a in run.attempts if a.channel == ch]:
        probe = ChannelSim(ch, samples, memory, cache, engines, num_inputs)
        probe.run(min(attempt.hi + 3, end_sample), [c for c, _ in plan] + extra)
        states = []
        for when in (attempt.lo, attempt.hi):
            view = probe.state_at(when)
            states.append(view[0] if view is not None else None)
        outcomes = run.decide(attempt, states[0], states[1], probe.exists)
        seen = acqrun.acq.unpack_record(attempt.pushed.record)["status"] if attempt.pushed.record else None
        start = outcomes == {defs.ACQ_FOUND} or (defs.ACQ_FOUND in outcomes and seen == defs.ACQ_FOUND)
        if start:
            latest = attempt.latest
            m = latest if attempt.start_sample >= latest + defs.START_LEAD else attempt.lo
            extra.append(Command(m, defs.CMD_START, attempt.words))
    return extra


def _replay_segment(segment, fes, phases, marks, end_sample, engines, loop_factory, exact_blanker=True, codeless=True,
                    seg_bursts=(), stamps=None, memory_drops=False, flat_peaks=(), num_inputs=defs.MAX_INPUTS):
    result = SegmentResult(segment.release, end_sample)
    host = HostState()
    reads = ReadModel(num_inputs)
    shadow_reads = []
    written_at = {}
    for access in segment.accesses:
        if access.cmd in ("R", "RV") and access.resp == "OKAY":
            expected = reads.expect(access, host.shadow)
            shadow_word = (access.addr - regs.CH_BASE) % regs.CH_STRIDE // 4 <= defs.CTX_RESTART_LAST
            if regs.CH_BASE <= access.addr < regs.CH_WINDOW_END and shadow_word:
                # judged once the handoffs are known, since a handoff load rewrites the shadow
                shadow_reads.append((access, expected, written_at.get(access.addr, -1)))
            elif expected is not None and (access.data ^ expected[0]) & expected[1]:
                result.problems.append(f"host_log line {access.line}: read {access.addr:04x} gave {access.data:08x}, "
                                       f"model expects {expected[0]:08x} under mask {expected[1]:08x}")
        if access.cmd in ("W", "WE") and access.resp == "OKAY":
            written_at[access.addr] = access.sample
        if access.cmd in ("R", "RV") and access.resp == "OKAY":
            reads.read(access)
        if access.cmd in ("W", "WE"):
            reads.write(access)
        host.apply(access)
    result.queues = host.queues
    for access in host.partial_accepted:
        result.problems.append(f"host_log line {access.line}: partial write to CH_CMD answered OKAY")
    samples, seg_fes, seg_phases, traces = segment_samples(fes, phases, segment.release, end_sample, host.cond,
                                                           host.blanker_writes, host.notch_writes, exact_blanker)
    result.samples = samples
    result.traces = traces
    result.host = host
    epochs = epoch_schedule(host.epoch_arms, end_sample, result.notes)
    result.epoch_samples = epochs
    cache = CodeCache()
    memory = TimedMemory(host.memory_log)
    acquisition = _replay_acquisition(segment, host, samples, memory, end_sample, engines, seg_bursts, result,
                                      stamps, flat_peaks, num_inputs)
    captures = {}
    sims = {}
    loops = {}
    writes, aiding, problems = monitor_writes(segment.accesses, codeless, num_inputs)
    result.problems.extend(problems)
    for ch in range(defs.NUM_CHANNELS):
        plan = host.commands.get(ch, [])
        handoffs = _handoff_commands(acquisition, ch, plan, samples, memory, cache, engines, end_sample, num_inputs)
        sim = ChannelSim(ch, samples, memory, cache, engines, num_inputs)
        if codeless and ch in aiding:
            sim.tap = TapRecord(end_sample)
        sims[ch] = sim
        loop = loop_factory(ch, host) if (loop_factory and (plan or handoffs)) else None
        loops[ch] = loop
        channel_result = sim.run(end_sample, [c for c, _ in plan] + handoffs, (), epochs, loop)
        result.channels[ch] = channel_result
        captures[ch] = {c.sample: c for c in channel_result.captures}
        refused = set(id(c) for c in channel_result.refused)
        for command, access in plan:
            expect = "SLVERR" if id(command) in refused else "OKAY"
            if access.resp not in (expect, "LOST"):
                result.problems.append(
                    f"host_log line {access.line}: CH_CMD ch {ch} op {command.op} at sample {command.sample}: "
                    f"model expects {expect}, seen {access.resp}")
        for symbol in channel_result.symbols:
            result.symbols.append(symbol)
        loading = [(a.lo - 1, a.latest + 1) for a in (acquisition.attempts if acquisition is not None else [])
                   if a.channel == ch]
        for refused_channel, access in host.shadow_refusals:
            # a handoff load to the channel refuses shadow writes as well
            if any(lo <= access.sample <= hi for lo, hi in loading):
                continue
            if refused_channel == ch and sim.exists and sim.pending_at(access.sample) is False:
                result.problems.append(f"host_log line {access.line}: shadow write to ch {ch} answered SLVERR, "
                                       f"but the model has no commit or restart pending at sample {access.sample}")
        for accepted_channel, access in host.shadow_writes:
            if accepted_channel == ch and sim.pending_at(access.sample) is True:
                result.problems.append(f"host_log line {access.line}: shadow write to ch {ch} answered OKAY "
                                       f"while the model has a commit or restart pending at sample {access.sample}")

    if seg_bursts:
        problems, notes = queues.check_reads(segment.accesses, host.queues, seg_bursts,
                                             queues.record_sizes(monitor_entries=bool(writes)))
        result.problems += problems
        result.notes += notes
    _check_shadow_reads(shadow_reads, acquisition, sims, result)
    if acquisition is not None:
        acquisition.finish()
        acquisition.check_fifo()
        acquisition.check_templates()
        acquisition.check_reads()
        drops = [a.data for a in segment.accesses if a.cmd in ("R", "RV") and a.resp == "OKAY"
                 and a.addr == regs.queue(defs.Q_ACQ, regs.Q_DROP_COUNT)]
        result.acq_compared, result.acq_figures = acquisition.compare(end_sample, drops[-1] if drops else 0)
        result.problems += [f"acquisition: {p}" for p in acquisition.problems]
        result.notes += [f"acquisition: {n}" for n in acquisition.notes]
    if codeless:
        losses = {ch: [event[2] for event in getattr(loops[ch], "events", []) if event[0] == "lock_loss"]
                  for ch in aiding if loops.get(ch) is not None}
        taps = {ch: sims[ch].tap for ch in aiding}
        result.monitor = Monitor(samples, taps, writes, losses, end_sample).run()
        for text in result.monitor.ambiguous:
            result.problems.append(f"monitor: {text}; the case must keep such writes apart")
        result.problems.extend(check_reads(segment.accesses, result.monitor))
    ends = [r.n_end for r in result.monitor.records] if result.monitor is not None else []
    _check_symbol_fifo(segment, host.queues[defs.Q_SYM], result, ends, judge_reads=not memory_drops,
                       seg_bursts=seg_bursts)

    # time marks of this segment, in segment cycles
    seg_marks = []
    for mark in marks:
        cycle = math.floor(mark) - segment.release
        if cycle >= 0 and (segment.end_cycle is None or math.floor(mark) < segment.end_cycle + segment.release):
            seg_marks.append(cycle)
    windows = {}
    if acquisition is not None:
        for attempt in acquisition.attempts:
            windows.setdefault(attempt.channel, []).append((attempt.lo, attempt.latest))
    _check_channel_reads(segment, sims, result, windows)
    _check_counter_reads(segment, sims, loops, result)
    _check_interrupt_reads(segment, sims, loops, seg_fes, marks, traces, result, memory_drops)
    _check_input_reads(segment, seg_fes[:num_inputs], seg_phases, marks, result)
    _check_front_reads(segment, traces, result)
    _check_absent_windows(segment, num_inputs, result)
    for seq, epoch in enumerate(epochs):
        taken = [c for c in seg_marks if c + 4 <= epoch * defs.CLK_PER_SAMPLE]
        close = [c for c in seg_marks if abs(c + 4 - epoch * defs.CLK_PER_SAMPLE) <= 2]
        if close:
            result.notes.append(f"time mark at cycle {close[0]} is within two cycles of epoch {epoch}")
        record_phases = []
        for k in range(defs.MAX_INPUTS):
            seen = bool((seg_fes[k].kind[:min(epoch, len(seg_fes[k]))] != ord("M")).any())
            record_phases.append(seg_phases[k] if seen else 0)
        caps = [captures[ch][epoch] for ch in range(defs.NUM_CHANNELS)]
        result.record_sets.append(RecordSet(seq, epoch, record_phases, bool(taken), taken[-1] if taken else 0, caps))
    return result


def _check_symbol_fifo(segment, queue, result, record_ends=(), judge_reads=True, seg_bursts=()):
    """Symbols and monitor records dropped by a stopped or waiting symbol queue, and the DROP_COUNT
    and MON_DROP_COUNT reads."""
    starts = None
    if seg_bursts:
        # the first burst of a ring fixes the offset of a start that waited for the stop
        _, _, times = queues.route(queue, seg_bursts, SYMBOL_BYTES)
        starts = [(start.sample if cycle == enabled else cycle // defs.CLK_PER_SAMPLE, start.size, offset)
                  for cycle, offset, enabled, start in times]
    fifo = SymbolFifo.replay(result.symbols, queue.switches, queue.size, queue.read_writes, record_ends, starts)
    result.symbol_fifo = fifo
    if queue.switches:
        first = queue.switches[0][0]
        for symbol, why in fifo.ambiguous:
            if symbol["sample"] >= first:
                what = "monitor record" if symbol["channel"] is None else f"symbol of channel {symbol['channel']}"
                result.problems.append(f"{what} at sample {symbol['sample']} {why}; "
                                       "the case must keep such pushes apart")
    if not judge_reads:
        return
    counters = ((regs.queue(defs.Q_SYM, regs.Q_DROP_COUNT), "symbol queue DROP_COUNT", fifo.count_at),
                (regs.CODELESS_WINDOW + regs.MON_DROP_COUNT, "MON_DROP_COUNT", fifo.records_count_at))
    for access in segment.accesses:
        for address, name, count_at in counters:
            if access.cmd in ("R", "RV") and access.resp == "OKAY" and access.addr == address:
                expected = count_at(access.sample)
                if expected is not None and access.data != expected:
                    result.problems.append(f"host_log line {access.line}: {name} read {access.data} at "
                                           f"sample {access.sample}, model expects {expected}")


def _check_shadow_reads(shadow_reads, acquisition, sims, result):
    """Shadow reads against the host's writes, or the words of a handoff load that wrote the shadow later.

    A load writes the shadow when it starts the channel or when the engine refuses its START; a busy
    target and a channel that the build does not have keep their shadow.
    """
    loads = {}
    if acquisition is not None:
        acquisition.finish()
        for attempt in acquisition.attempts:
            status = attempt.pushed.status
            if status == defs.ACQ_FOUND or (status == defs.ACQ_REFUSED and sims[attempt.channel].exists):
                loads.setdefault(attempt.channel, []).append(attempt)
    for access, expected, last_write in shadow_reads:
        ch = (access.addr - regs.CH_BASE) // regs.CH_STRIDE
        word = (access.addr - regs.CH_BASE) % regs.CH_STRIDE // 4
        value, mask = expected if expected is not None else (0, 0)
        judged = True
        for attempt in loads.get(ch, []):
            if attempt.lo - 1 <= access.sample <= attempt.latest + 1:
                judged = False
            elif access.sample > attempt.latest + 1 and last_write < attempt.lo:
                value, mask = attempt.words[word], 0xFFFFFFFF
        if judged and (access.data ^ value) & mask:
            result.problems.append(f"host_log line {access.line}: read {access.addr:04x} gave {access.data:08x}, "
                                   f"model expects {value:08x} under mask {mask:08x}")


def _check_channel_reads(segment, sims, result, handoff_windows=None):
    """STATE and STATUS words and REFUSED_COUNT against the channels' own timelines.

    A read inside the window in which a handoff may load the channel is not judged.
    """
    refused_before = 0
    refused_ids = set()
    for sim in sims.values():
        refused_ids.update(id(c) for c in sim.result.refused)
    command_index = {}
    for ch, sim in sims.items():
        for command in sim.result.accepted + sim.result.refused:
            command_index[(ch, command.sample)] = command
    for access in segment.accesses:
        if access.cmd in ("W", "WE") and access.addr == regs.REG_CH_CMD:
            ch = access.data & 0x3F
            command = command_index.get((ch, access.sample))
            if command is not None and id(command) in refused_ids:
                refused_before += 1
            continue
        if access.cmd not in ("R", "RV") or access.resp != "OKAY":
            continue
        if access.addr == regs.REG_REFUSED_COUNT:
            if access.data != refused_before:
                result.problems.append(f"host_log line {access.line}: REFUSED_COUNT {access.data}, "
                                       f"model expects {refused_before}")
            continue
        if not regs.CH_BASE <= access.addr < regs.CH_WINDOW_END:
            continue
        ch = (access.addr - regs.CH_BASE) // regs.CH_STRIDE
        word = (access.addr - regs.CH_BASE) % regs.CH_STRIDE // 4
        if word not in (defs.CTX_STATE, defs.CTX_STATUS):
            continue
        if any(lo - 1 <= access.sample <= hi + 1 for lo, hi in (handoff_windows or {}).get(ch, [])):
            continue
        view = sims[ch].state_at(access.sample)
        if view is None:
            continue
        state, gen, commit, restart, status = view
        if word == defs.CTX_STATE:
            expected, mask = state | (commit << 2) | (restart << 3) | (gen << 8), 0xFF0F
        else:
            expected, mask = status, 0xFFFF
        if (access.data ^ expected) & mask:
            result.problems.append(f"host_log line {access.line}: channel {ch} word {word} read {access.data:08x} at "
                                   f"sample {access.sample}, model expects {expected:08x} under mask {mask:04x}")


def _count_window(flags, lo, hi):
    """Counts of flags over periods before lo and up to hi (the read may land on either side)."""
    return int(flags[:max(lo, 0)].sum()), int(flags[:max(hi + 1, 0)].sum())


def _check_input_reads(segment, seg_fes, seg_phases, marks, result):
    """Strobe status and counters, sample and cycle counts, time-mark count and TMARK."""
    seg_marks = sorted(math.floor(m) - segment.release for m in marks if math.floor(m) >= segment.release)
    latched_high = {0}
    for access in segment.accesses:
        if access.cmd not in ("R", "RV") or access.resp != "OKAY":
            continue
        if access.addr == regs.REG_TMARK_LO:
            values = [v for v in _tmark_values(seg_marks, access.cycle) if v & 0xFFFFFFFF == access.data]
            if not values:
                shown = ", ".join(str(v) for v in sorted(_tmark_values(seg_marks, access.cycle)))
                result.problems.append(f"host_log line {access.line}: TMARK_LO read {access.data} in cycle "
                                       f"{access.cycle}, model expects one of {shown}")
            latched_high = {v >> 32 for v in values}
            continue
        if access.addr == regs.REG_TMARK_HI:
            if len(latched_high) == 1 and access.data != next(iter(latched_high)) & 0xFFFFFFFF:
                result.problems.append(f"host_log line {access.line}: TMARK_HI read {access.data:#x}, model "
                                       f"expects {next(iter(latched_high)):#x} latched by the last TMARK_LO read")
            continue
        s = access.sample
        expected = None
        if access.addr == regs.REG_SAMPLE_LO:
            expected = ((s - 3) & 0xFFFFFFFF, s & 0xFFFFFFFF)
        elif access.addr == regs.REG_CYCLE_LO:
            expected = ((access.cycle - 24) & 0xFFFFFFFF, access.cycle & 0xFFFFFFFF)
        elif access.addr == regs.REG_TMARK_COUNT:
            expected = (sum(1 for w in seg_marks if w + 3 < access.cycle - 24), sum(1 for w in seg_marks if w + 3 <= access.cycle))
        for k in range(len(seg_fes)):
            fe = seg_fes[k]
            strobed = fe.kind != ord("M")
            first = int(strobed.argmax()) if strobed.any() else len(fe.kind)
            after = (fe.kind[:len(fe.kind)] == ord("M")) & (_indices(len(fe.kind)) > first)
            doubles = (fe.kind == ord("D")) & (_indices(len(fe.kind)) >= first)
            # the strobe status may be kept anywhere along the conditioning's pipeline
            lag = STROBE_STATUS_LAG
            if access.addr == regs.cond(k, regs.COND_STROBE):
                if first < s - lag:
                    expected = ((1 << regs.STROBE_SEEN) | seg_phases[k],) * 2
                elif first > s + 1:
                    expected = (0, 0)
            elif access.addr == regs.cond(k, regs.COND_MISS_COUNT):
                expected = tuple(min(v, 0xFFFF) for v in _count_window(after, s - lag, s))
            elif access.addr == regs.cond(k, regs.COND_DOUBLE_COUNT):
                expected = tuple(min(v, 0xFFFF) for v in _count_window(doubles, s - lag, s))
        if expected is None:
            continue
        lo, hi = expected
        value = access.data
        ok = lo <= value <= hi if lo <= hi else (value >= lo or value <= hi)
        if not ok:
            result.problems.append(f"host_log line {access.line}: read {access.addr:04x} gave {value} at sample {s}, "
                                   f"model expects {lo}" + (f" to {hi}" if hi != lo else ""))


def _tmark_values(seg_marks, cycle):
    """TMARK values that a read answered in `cycle` may return: the last mark sure to be visible
    (0 before any) and every mark that may or may not be visible yet."""
    sure = [w for w in seg_marks if w + 3 < cycle - 24]
    return {sure[-1] if sure else 0} | {w for w in seg_marks if cycle - 24 <= w + 3 <= cycle}


def _check_absent_windows(segment, num_inputs, result):
    """Every access to the windows of absent inputs answers SLVERR, and its reads return 0."""
    for access in segment.accesses:
        if access.resp == "LOST" or not absent_window(access.addr, num_inputs):
            continue
        read = access.cmd in ("R", "RV", "RE")
        if access.resp != "SLVERR":
            result.problems.append(f"host_log line {access.line}: {'read' if read else 'write'} of {access.addr:04x} "
                                   f"answered {access.resp}, but it is unmapped with {num_inputs} inputs")
        elif read and access.data != 0:
            result.problems.append(f"host_log line {access.line}: unmapped read of {access.addr:04x} answered SLVERR "
                                   f"with data {access.data:08x}, expected 0")


# A unit read is answered within a few cycles, so the state it returns is one of these periods
FRONT_READ_SPAN = 4


def _front_state(traces, addr):
    """(per-period values, value before period 0, periods a read may run ahead) of a state register, or None."""
    if regs.BLANKER_WINDOW <= addr < regs.BLANKER_WINDOW + regs.BLANK_STRIDE * defs.MAX_INPUTS:
        trace = traces[(addr - regs.BLANKER_WINDOW) // regs.BLANK_STRIDE].blanker
        offset = addr % regs.BLANK_STRIDE
        values = {regs.BLANK_FLOOR: trace.floor, regs.BLANK_COUNT: trace.count, regs.BLANK_DUTY: trace.duty,
                  regs.BLANK_DUTY_SEQ: trace.duty_seq, regs.BLANK_STATUS: trace.training}.get(offset)
        return None if values is None else (values, 0, 0)
    if regs.NOTCH_WINDOW <= addr < regs.NOTCH_WINDOW + regs.NOTCH_STRIDE * defs.MAX_INPUTS:
        offset = addr % regs.NOTCH_STRIDE
        freqs = traces[(addr - regs.NOTCH_WINDOW) // regs.NOTCH_STRIDE].notch_freqs
        if offset in (regs.NOTCH0_FREQ, regs.NOTCH1_FREQ):
            # F of the next period is already fixed, so a read may show it
            return freqs[offset // regs.NOTCH_SECTION_STRIDE], 0, 1
    return None


def _check_front_reads(segment, traces, result):
    """Blanker and notch state reads: a value the state held in the periods around the answer."""
    for access in segment.accesses:
        if access.cmd not in ("R", "RV") or access.resp != "OKAY":
            continue
        state = _front_state(traces, access.addr)
        if state is None:
            continue
        values, initial, ahead = state
        last = min(access.sample + ahead, len(values) - 1)
        first = access.sample - FRONT_READ_SPAN
        allowed = {int(v) & 0xFFFFFFFF for v in values[max(first, 0):last + 1]}
        allowed.add(int(values[first - 1]) & 0xFFFFFFFF if first >= 1 else initial)
        if access.data not in allowed:
            shown = ", ".join(f"{v:#x}" for v in sorted(allowed)[:6])
            result.problems.append(f"host_log line {access.line}: read {access.addr:04x} gave {access.data:#x} at "
                                   f"sample {access.sample}, model allows {shown}")


def _indices(count):
    return np.arange(count)


# An issue and its update follow the dump within 700 cycles, so within 88 samples.
ISSUE_SAMPLES = 88


def _loop_events(loops, kind):
    """(dump sample, channel) of every loop event of one kind, in sample order."""
    return sorted((event[2], event[1]) for loop in loops.values() if loop is not None
                  for event in getattr(loop, "events", []) if event[0] == kind)


def _spacing_events(sims):
    """Dump samples of the pilot dumps that break the spacing rule, over every channel."""
    return sorted(x for sim in sims.values() for x in sim.result.spacing_samples)


def _last_event_channels(events, s):
    """Channels that the last event seen by a read at sample s may come from, or None before any
    event is sure to have been counted."""
    sure = [x for x, _ in events if x + ISSUE_SAMPLES < s]
    if not sure:
        return None
    return {ch for x, ch in events if x <= s and x + ISSUE_SAMPLES >= sure[-1]}


def _check_counter_reads(segment, sims, loops, result):
    """LATE_COUNT is always 0; STALE_COUNT, LOCK_LOSS_COUNT, DD_FALLBACK_COUNT and SPACING_COUNT lie in
    the range the timing allows, and DD_FALLBACK_CHANNEL names a channel that may have fallen back last."""
    stale = sorted(s for sim in sims.values() for s in sim.result.stale_samples)
    cancelled = sorted(s for sim in sims.values() for s in sim.result.cancelled_samples)
    losses = [x for x, _ in _loop_events(loops, "lock_loss")]
    fallbacks = _loop_events(loops, "dd_fallback")
    spacing = _spacing_events(sims)
    for access in segment.accesses:
        if access.cmd not in ("R", "RV") or access.resp != "OKAY":
            continue
        s = access.sample
        if access.addr == regs.REG_LATE_COUNT:
            lo = hi = 0
        elif access.addr == regs.REG_STALE_COUNT:
            lo = sum(1 for x in stale if x < s - 1)
            hi = sum(1 for x in stale if x <= s + 1) + sum(1 for x in cancelled if x <= s + ISSUE_SAMPLES)
        elif access.addr == regs.REG_LOCK_LOSS_COUNT:
            lo = sum(1 for x in losses if x + ISSUE_SAMPLES < s)
            hi = sum(1 for x in losses if x <= s)
        elif access.addr == regs.REG_DD_FALLBACK_COUNT:
            lo = sum(1 for x, _ in fallbacks if x + ISSUE_SAMPLES < s)
            hi = sum(1 for x, _ in fallbacks if x <= s)
        elif access.addr == regs.REG_SPACING_COUNT:
            lo = sum(1 for x in spacing if x + ISSUE_SAMPLES < s)
            hi = sum(1 for x in spacing if x <= s)
        elif access.addr == regs.REG_DD_FALLBACK_CHANNEL:
            channels = _last_event_channels(fallbacks, s)
            if channels is not None and access.data & 0x3F not in channels:
                result.problems.append(f"host_log line {access.line}: DD_FALLBACK_CHANNEL read {access.data & 0x3F} "
                                       f"at sample {s}, model expects one of {sorted(channels)}")
            continue
        else:
            continue
        if not lo <= access.data <= hi:
            result.problems.append(f"host_log line {access.line}: read {access.addr:04x} gave {access.data} at sample "
                                   f"{s}, model expects {lo}" + (f" to {hi}" if hi != lo else ""))


def _interrupt_events(segment, sims, loops, seg_fes, marks, traces):
    """Per INT_STATUS bit that the model follows: (event samples, samples the event may lag)."""
    events = {}
    lag = STROBE_STATUS_LAG
    miss, double = [], []
    for fe in seg_fes:
        strobed = fe.kind != ord("M")
        if not strobed.any():
            continue
        first = int(strobed.argmax())
        periods = np.arange(len(fe.kind))
        miss += (periods[(fe.kind == ord("M")) & (periods > first)] + 1).tolist()
        double += periods[(fe.kind == ord("D")) & (periods >= first)].tolist()
    events[regs.INT_STROBE_MISS] = (miss, lag)
    events[regs.INT_STROBE_DOUBLE] = (double, lag)
    events[regs.INT_CMD_REFUSED] = ([c.sample for sim in sims.values() for c in sim.result.refused], 1)
    events[regs.INT_LATE_UPDATE] = ([], 0)
    events[regs.INT_SATURATION] = ([d.sample for sim in sims.values() for d in sim.result.dumps if d.sat],
                                   ISSUE_SAMPLES)
    events[regs.INT_LOCK_LOSS] = ([x for x, _ in _loop_events(loops, "lock_loss")], ISSUE_SAMPLES)
    events[regs.INT_DD_FALLBACK] = ([x for x, _ in _loop_events(loops, "dd_fallback")], ISSUE_SAMPLES)
    events[regs.INT_DUMP_SPACING] = (_spacing_events(sims), ISSUE_SAMPLES)
    tmarks = [(math.floor(m) - segment.release + 3) // defs.CLK_PER_SAMPLE for m in marks
              if math.floor(m) >= segment.release]
    events[regs.INT_TIME_MARK] = (tmarks, 1)
    events[regs.INT_BLANK_SATURATION] = (sorted(t for trace in traces for t in trace.blanker.saturation_events), 2)
    return events


def _check_interrupt_reads(segment, sims, loops, seg_fes, marks, traces, result, memory_drops=False):
    """INT_STATUS bits of events on the sample grid, where no event or clear lies close to the read."""
    events = _interrupt_events(segment, sims, loops, seg_fes, marks, traces)
    # the acquisition queue raises the same event, so it is followed only without acquisition records
    if result.symbol_fifo is not None and result.acq is None and not memory_drops:
        drops = [s["sample"] for s in result.symbol_fifo.dropped] + result.symbol_fifo.dropped_records
        events[regs.INT_QUEUE_FULL] = (drops, RECORD_PUSH_SAMPLES + 1 if result.symbol_fifo.dropped_records
                                       else SYMBOL_PUSH_SAMPLES + 1)
    cleared = {bit: -10 for bit in events}
    for access in segment.accesses:
        if access.resp != "OKAY" or access.addr != regs.REG_INT_STATUS:
            continue
        s = access.sample
        if access.cmd in ("W", "WE"):
            for bit in events:
                if access.data >> bit & 1:
                    cleared[bit] = s
            continue
        if access.cmd not in ("R", "RV"):
            continue
        for bit, (samples, lag) in events.items():
            since = cleared[bit]
            sure = any(e > since + 1 and e + lag < s - 1 for e in samples)
            maybe = any(e + lag >= since - 1 and e <= s + 1 for e in samples)
            seen = access.data >> bit & 1
            if sure and not seen:
                result.problems.append(f"host_log line {access.line}: INT_STATUS bit {bit} clear at sample {s}, "
                                       f"but the model has an event since the last clear")
            elif not maybe and seen:
                result.problems.append(f"host_log line {access.line}: INT_STATUS bit {bit} set at sample {s}, "
                                       f"but the model has no event since the last clear")
