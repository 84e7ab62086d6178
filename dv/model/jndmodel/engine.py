"""Channel correlation, integration, dumps, contexts, commands, updates and captures.

Channels are independent apart from the loop, so each one is simulated on its own over the
conditioned samples. Rates and context are constant between events, so the state of every
sample in a stretch without an event or an epoch edge is closed-form and vectorized.

Engine-level use (benches)::

    sim = ChannelSim(channel, samples, memory)
    result = sim.run(end_sample, commands=[Command(m, CMD_START, words)], updates=[...],
                     captures=[epoch samples], loop=None)
    result.dumps      # DumpRecord list (.to_dict(), .pack(), .hex())
    result.captures   # Capture list (.pack(), .meas_words())

`samples` is a CondSamples (conditioned inputs indexed by correlator sample).
A Command's `sample` is m, the sample count when its write response was given; it takes
effect from m + 1. An UpdateEvent gives the update and the dump sample it was computed from;
it applies at dump + UPDATE_DELAY. One that arrives in that sample or later (after its tick, so
after the capture point) is late and applies from arrival + 1. A STOP at m discards the updates
that arrived in m or before without a count, and one that arrives later is stale. An update
from `loop` has no arrival, so the stop discards it and notes it in `cancelled_samples`, since
it may also arrive after m and count as stale.
`loop` is an optional callable(dump) -> (Update or None, symbol or None) called at every dump.
With `tap=TapRecord(end)` set on the ChannelSim before run(), the channel's codeless tap of
every sample is kept (the state at the start of the sample, as the monitor sees it).
"""

from dataclasses import dataclass, field

import numpy as np

from . import defs
from .codes import CodeCache, CodeMemory, secondary_code
from .context import Context
from .lo import COS, SIN
from .records import Capture, DumpRecord, Update

MASK48 = (1 << 48) - 1
MASK32 = 0xFFFFFFFF
ACC_MAX = (1 << (defs.ACC_W - 1)) - 1
ACC_MIN = -(1 << (defs.ACC_W - 1))
BLANK_MAX = (1 << defs.BLANK_COUNT_W) - 1

CMD_NAMES = {"START": defs.CMD_START, "STOP": defs.CMD_STOP, "COMMIT": defs.CMD_COMMIT, "RESTART": defs.CMD_RESTART}


@dataclass
class Command:
    sample: int
    op: int
    words: list = None

    def __post_init__(self):
        if isinstance(self.op, str):
            self.op = CMD_NAMES[self.op.upper()]


@dataclass
class UpdateEvent:
    dump_sample: int
    update: Update
    arrival: int = None

    @property
    def due(self):
        return self.dump_sample + defs.UPDATE_DELAY


@dataclass
class ChannelResult:
    channel: int
    dumps: list = field(default_factory=list)
    captures: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    refused: list = field(default_factory=list)
    accepted: list = field(default_factory=list)
    late: int = 0
    stale: int = 0
    saturation_events: int = 0
    lock_loss: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    pending: list = field(default_factory=list)
    timeline: list = field(default_factory=list)
    stale_samples: list = field(default_factory=list)
    cancelled_samples: list = field(default_factory=list)
    spacing_samples: list = field(default_factory=list)


class TapRecord:
    """The codeless tap of one channel on every sample: state at the start of the sample."""

    def __init__(self, count):
        self.count = count
        self.phase = np.zeros(count, dtype=np.uint64)
        self.rate = np.zeros(count, dtype=np.int64)
        self.chip = np.zeros(count, dtype=np.int64)
        self.frac = np.zeros(count, dtype=np.int64)
        self.epoch = np.zeros(count, dtype=bool)
        self.state = np.full(count, defs.CH_IDLE, dtype=np.int64)
        self.gen = np.zeros(count, dtype=np.int64)
        self.input = np.zeros(count, dtype=np.int64)

    def control(self, n0, n1, state, gen):
        n1 = min(n1, self.count)
        self.state[n0:n1] = state
        self.gen[n0:n1] = gen

    def active(self, n0, phase, rate, chip, frac, input_select, epoch_first):
        n1 = min(n0 + len(phase), self.count)
        if n1 <= n0:
            return
        used = n1 - n0
        self.phase[n0:n1] = phase[:used]
        self.rate[n0:n1] = rate
        self.chip[n0:n1] = chip[:used]
        self.frac[n0:n1] = frac[:used]
        self.input[n0:n1] = input_select
        if epoch_first:
            self.epoch[n0] = True


def code_rate_in_force(rate):
    return defs.CODE_RATE_MAX if rate > defs.CODE_RATE_MAX else rate


def wrap48(value):
    value &= MASK48
    return value - (1 << 48) if value >> 47 else value


def saturating_add(acc, values, bound):
    """Add the samples one at a time with saturation; returns (acc, clipped)."""
    if len(values) == 0:
        return acc, False
    if abs(acc) + bound <= ACC_MAX:
        return acc + int(values.sum()), False
    running = np.cumsum(values) + acc
    if running.max() <= ACC_MAX and running.min() >= ACC_MIN:
        return int(running[-1]), False
    clipped = False
    for value in values.tolist():
        acc += value
        if acc > ACC_MAX:
            acc, clipped = ACC_MAX, True
        elif acc < ACC_MIN:
            acc, clipped = ACC_MIN, True
    return acc, clipped


class ChannelSim:
    """One channel of an engine, driven sample by sample in closed-form stretches."""

    def __init__(self, channel, samples, memory=None, cache=None, num_engines=defs.MAX_ENGINES,
                 num_inputs=defs.MAX_INPUTS):
        self.channel = channel
        self.samples = samples
        self.memory = memory if memory is not None else CodeMemory()
        self.cache = cache or CodeCache()
        self.exists = channel < defs.SLOTS_PER_ENGINE * num_engines
        self.num_inputs = num_inputs
        self.state = defs.CH_IDLE
        self.gen = 0
        self.status = 0
        self.commit_pending = None
        self.restart_pending = False
        self.held = []
        self.stage_pending = None
        self.ctx = None
        self.result = ChannelResult(channel)
        self.tap = None
        self.epoch_first = False
        self.last_pilot_dump = None

    # channel start and code set-up
    def _load_codes(self, memory):
        ctx = self.ctx
        self.code_len = max(ctx.words[defs.CTX_CODE_LEN] & ((1 << defs.CHIP_W) - 1), 2)
        self.pilot_code = ctx.code(True)
        self.data_code = ctx.code(False)
        self.pilot_bits = self.cache.primary(self.pilot_code, memory)
        self.data_bits = self.cache.primary(self.data_code, memory)
        self.pilot_sec = secondary_code(self.pilot_code, memory.scode)
        self.data_sec = secondary_code(self.data_code, memory.scode)

    def _activate(self):
        ctx = self.ctx
        self.state = defs.CH_ACTIVE
        self.chip = 0
        self.frac = ctx.start_frac
        self.phi = ctx.start_phase & MASK48
        self.cycles = 0
        self.free_pilot = 0
        self.free_data = 0
        self.carr_rate = ctx.carr_rate
        self.code_rate = ctx.code_rate
        self._load_warm(ctx)
        self.first_epoch = True
        self.epoch_first = True
        self._restart_all()
        self.first_pending = True

    def _load_warm(self, ctx):
        warm = ctx.warm
        if warm["warm_en"]:
            self.pilot_off, self.data_off = warm["pilot_off"], warm["data_off"]
            self.polarity, self.wipe, self.long = warm["polarity"], warm["wipe"], warm["long"]
            self.warm_ladder, self.warm_flag = warm["ladder"], 1
        else:
            self.pilot_off = self.data_off = self.polarity = self.wipe = self.long = 0
            self.warm_ladder, self.warm_flag = 0, 0
        self.status = 0

    def _restart_pilot(self):
        for index in list(range(5)) + [defs.ACC_PILOT_PROMPT]:
            self.acc[index] = [0, 0]
            self.sat &= ~(1 << index)
        self.blank_count = 0
        self.pilot_count = 0

    def _restart_data(self):
        self.acc[defs.ACC_DATA_PROMPT] = [0, 0]
        self.sat &= ~(1 << defs.ACC_DATA_PROMPT)
        self.data_count = 0

    def _restart_all(self):
        self.acc = [[0, 0] for _ in range(defs.NUM_ACC)]
        self.sat = 0
        self.blank_count = 0
        self.pilot_count = 0
        self.data_count = 0

    # positions and lengths
    def _pilot_pos(self):
        length = self.pilot_code.sec_length
        return (self.free_pilot + self.pilot_off) % length

    def _data_pos(self):
        length = self.data_code.sec_length
        return (self.free_data + self.data_off) % length

    def _lengths(self):
        if self.long:
            return self.ctx.pilot_len, self.ctx.data_len
        return 1, 1

    # commands
    def _command(self, command):
        m = command.sample
        op = command.op
        if not self.exists:
            return False
        # a shadow that names an absent input is refused by every command that uses it
        if op in (defs.CMD_START, defs.CMD_COMMIT, defs.CMD_RESTART) and \
                Context(command.words).input >= self.num_inputs:
            return False
        if op == defs.CMD_START:
            if self.state != defs.CH_IDLE:
                return False
            ctx = Context(command.words)
            if ctx.start_sample < m + defs.START_LEAD:
                return False
            self.ctx = ctx
            self.start_memory = self.memory.at(m + 1) if hasattr(self.memory, "at") else self.memory.copy()
            self.gen = (self.gen + 1) & 0xFF
            self.state = defs.CH_ARMED
            return True
        if op == defs.CMD_STOP:
            if self.state not in (defs.CH_ARMED, defs.CH_ACTIVE):
                return False
            self.state = defs.CH_IDLE
            self.gen = (self.gen + 1) & 0xFF
            self._close_pending(m + 1)
            self.commit_pending = None
            self.restart_pending = False
            # Updates that arrive after m are not held at the stop. They stay and are dropped
            # as stale on their apply sample. An update of unknown arrival may be either.
            later = [event for event in self.held if event.arrival is not None and event.arrival > m]
            unknown = [event for event in self.held if event.arrival is None]
            self.result.cancelled_samples += [m + 1] * len(unknown)
            self.held = later
            self.stage_pending = None
            return True
        if op in (defs.CMD_COMMIT, defs.CMD_RESTART):
            if self.state != defs.CH_ACTIVE:
                return False
            shadow = Context(command.words)
            if self.commit_pending is None:
                self.result.pending.append([m, None])
            if op == defs.CMD_RESTART:
                self.restart_pending = True
            self.commit_pending = shadow
            return True
        return False

    # dumps and applies on an epoch edge
    def _epoch_edge(self, n, loop, applied_now=()):
        old_pilot_pos, old_data_pos = self._pilot_pos(), self._data_pos()
        pilot_len, data_len = self._lengths()
        self.first_epoch = False
        self.free_pilot = (self.free_pilot + 1) % self.pilot_code.sec_length
        self.free_data = (self.free_data + 1) % self.data_code.sec_length
        self.pilot_count += 1
        self.data_count += 1
        pilot_done = self.pilot_count >= pilot_len or self._pilot_pos() == 0
        data_done = self.data_count >= data_len or self._data_pos() == 0
        if not (pilot_done or data_done):
            return
        first = int(pilot_done and self.first_pending)
        if pilot_done:
            self._check_spacing(n, first)
        record = DumpRecord(
            acc=[tuple(pair) for pair in self.acc], sample=n, gen=self.gen, pilot_done=int(pilot_done),
            data_done=int(data_done), data_full=int(data_done and self.data_count == data_len), first=first,
            blank_count=self.blank_count, sat=self.sat, pilot_pos=old_pilot_pos, data_pos=old_data_pos,
            pilot_len=pilot_len, data_len=data_len, wipe=self.wipe, long=self.long, polarity=self.polarity,
            profile=self.ctx.profile, carr_rate=self.carr_rate, code_rate=self.code_rate,
            pilot_off=self.pilot_off, data_off=self.data_off, warm_ladder=self.warm_ladder, warm=self.warm_flag,
            channel=self.channel, cfg=self.ctx.cfg, sec=self.ctx.sec)
        self.result.dumps.append(record)
        if record.sat:
            self.result.saturation_events += 1
        if pilot_done:
            self.first_pending = False
            self._restart_pilot()
        if data_done:
            self._restart_data()
        if pilot_done and self.commit_pending is not None:
            self.ctx = self.ctx.committable_from(self.commit_pending)
            self._restart_all()
            if self.restart_pending:
                shadow = self.commit_pending
                self.carr_rate = shadow.carr_rate
                self.code_rate = shadow.code_rate
                self.ctx.words[defs.CTX_CARR_RATE_LO:defs.CTX_WARM + 1] = shadow.words[defs.CTX_CARR_RATE_LO:defs.CTX_WARM + 1]
                self._load_warm(shadow)
                self.gen = (self.gen + 1) & 0xFF
                self.first_pending = True
                self.stage_pending = None
                # an update of the old generation applied on this same sample loses to the restart
                self.result.stale += len(applied_now)
                self.result.stale_samples += [n] * len(applied_now)
            self.commit_pending = None
            self.restart_pending = False
            self._close_pending(n)
        if loop is not None:
            update, symbol = loop(record)
            if symbol is not None:
                self.result.symbols.append(symbol)
            if update is not None:
                self.held.append(UpdateEvent(n, update))
                self.result.updates.append(UpdateEvent(n, update))
        self._pending_dump_pilot = pilot_done

    def _check_spacing(self, n, first):
        """Spacing rule of a pilot dump, with the status word in force on the dump sample (an update
        applied on it included, a restart applied on it not yet)."""
        previous, self.last_pilot_dump = self.last_pilot_dump, n
        if first or previous is None:
            return
        gap = n - previous
        ladder = (self.status >> defs.ST_LADDER_LSB) & ((1 << defs.LADDER_W) - 1)
        if gap < defs.DUMP_SPACING_MIN or (gap < defs.SYNC_SPACING_MIN and ladder == defs.LADDER_PHASE_LOCK):
            self.result.spacing_samples.append(n)

    def _note_state(self, n):
        view = (self.state, self.gen, int(self.commit_pending is not None and not self.restart_pending),
                int(self.restart_pending), self.status if self.state == defs.CH_ACTIVE else 0)
        if not self.result.timeline or self.result.timeline[-1][1:] != view:
            self.result.timeline.append((n,) + view)

    def state_at(self, sample):
        """(state, gen, commit pending, restart pending, status) in force on a sample, or None near a change."""
        current = (defs.CH_IDLE, 0, 0, 0, 0)
        for entry in self.result.timeline:
            if abs(entry[0] - sample) <= 1 and entry[1:] != current:
                return None
            if entry[0] > sample:
                break
            current = entry[1:]
        return current

    def _close_pending(self, n):
        if self.result.pending and self.result.pending[-1][1] is None:
            self.result.pending[-1][1] = n

    def pending_at(self, sample):
        """True, False, or None when the sample is within one of a pending interval's ends."""
        for start, stop in self.result.pending:
            stop = self.end if stop is None else stop
            if start < sample < stop:
                return True
            if sample in (start, stop) or sample == start + 1:
                return None
        return False

    def _apply_updates(self, n):
        keep = []
        applied = []
        for event in self.held:
            late = event.arrival is not None and event.arrival >= event.due
            apply_at = event.arrival + 1 if late else event.due
            if apply_at > n:
                keep.append(event)
                continue
            update = event.update
            if update.gen != self.gen or self.state != defs.CH_ACTIVE:
                self.result.stale += 1
                self.result.stale_samples.append(n)
                continue
            if late:
                self.result.late += 1
            self.carr_rate = update.carr_rate
            self.code_rate = update.code_rate
            self.status = update.status
            if update.stage_valid:
                self.stage_pending = update
            applied.append(event)
        self.held = keep
        return applied

    def _apply_stage(self):
        update = self.stage_pending
        self.stage_pending = None
        self.pilot_off, self.data_off = update.pilot_off, update.data_off
        self.polarity, self.wipe, self.long = update.polarity, update.wipe, update.long

    def _capture(self, n):
        if self.state != defs.CH_ACTIVE:
            return Capture(self.channel, n, gen=self.gen, state=self.state)
        return Capture(self.channel, n, frac=self.frac, chip=self.chip, pilot_pos=self._pilot_pos(), phase=self.phi,
                       gen=self.gen, state=self.state, cycles=self.cycles & MASK32, code_rate=self.code_rate & MASK32,
                       carr_rate=self.carr_rate & MASK48, status=self.status)

    # the closed-form stretch
    def _samples_left_in_epoch(self):
        rate = 4 * code_rate_in_force(self.code_rate)
        if rate == 0:
            return None
        need = ((self.code_len - self.chip) << 32) - self.frac
        return max(1, -(-need // rate))

    def _process(self, n0, n1):
        count = n1 - n0
        if count <= 0:
            return
        steps = np.arange(count, dtype=np.int64)
        rate_u = self.carr_rate & MASK48
        phi = (np.uint64(self.phi) + np.uint64(rate_u) * steps.astype(np.uint64)) & np.uint64(MASK48)
        lo_index = (phi >> np.uint64(43)).astype(np.int64)
        code_step = 4 * code_rate_in_force(self.code_rate)
        total = self.frac + code_step * steps
        chip = self.chip + (total >> 32)
        frac = total & MASK32
        source = self.ctx.input
        s_i = self.samples.i[source, n0:n1]
        s_q = self.samples.q[source, n0:n1]
        blank = self.samples.blank[source, n0:n1]
        if self.tap is not None:
            self.tap.active(n0, phi, wrap48(self.carr_rate), chip, frac, source, self.epoch_first)
        self.epoch_first = False
        cos, sin = COS[lo_index], SIN[lo_index]
        w_i = s_i * cos + s_q * sin
        w_q = s_q * cos - s_i * sin
        w_i[blank] = 0
        w_q[blank] = 0
        self.blank_count = min(BLANK_MAX, self.blank_count + int(blank.sum()))
        bound_i = int(np.abs(w_i).sum())
        bound_q = int(np.abs(w_q).sum())

        pilot_sign = 1
        data_sign = 1
        if self.wipe:
            pilot_sign = 1 - 2 * (int(self.pilot_sec[self._pilot_pos()]) ^ self.polarity)
            data_sign = 1 - 2 * (int(self.data_sec[self._data_pos()]) ^ self.polarity)

        chip_values = []
        fine = (frac >> 26).astype(np.int64)
        for offset in self.ctx.tap_offsets:
            x = 64 * chip + fine + offset
            tap_chip = x >> 6
            value = 1 - 2 * self.pilot_bits[tap_chip % self.code_len].astype(np.int64)
            if self.pilot_code.boc:
                value = value * (1 - 2 * ((x & 63) >> 5))
            if self.first_epoch:
                value = np.where(tap_chip < 0, 0, value)
            chip_values.append(value * pilot_sign)
        half = (frac >> 31).astype(np.int64)
        data_value = 1 - 2 * self.data_bits[chip].astype(np.int64)
        if self.data_code.boc:
            data_value = data_value * (1 - 2 * half)
        chip_values.append(data_value * data_sign)
        pilot_value = 1 - 2 * self.pilot_bits[chip].astype(np.int64)
        if self.pilot_code.boc:
            pilot_value = pilot_value * (1 - 2 * half)
        chip_values.append(pilot_value * pilot_sign)

        for index, value in enumerate(chip_values):
            acc_i, clip_i = saturating_add(self.acc[index][0], w_i * value, bound_i)
            acc_q, clip_q = saturating_add(self.acc[index][1], w_q * value, bound_q)
            self.acc[index] = [acc_i, acc_q]
            if clip_i or clip_q:
                self.sat |= 1 << index

        phase = self.phi + self.carr_rate * count
        self.cycles = (self.cycles + (phase >> 48)) & MASK32
        self.phi = phase & MASK48
        total_end = self.frac + code_step * count
        self.chip += total_end >> 32
        self.frac = total_end & MASK32

    def run(self, end, commands=(), updates=(), captures=(), loop=None, begin=0):
        """Run samples begin .. end-1 and return the ChannelResult."""
        commands = sorted(commands, key=lambda c: c.sample)
        for event in updates:
            self.held.append(event)
        capture_set = sorted(set(s for s in captures if begin <= s < end))
        edge_pending = False
        n = begin
        command_index = 0
        capture_index = 0
        while n < end:
            # commands taking effect on this sample
            while command_index < len(commands) and commands[command_index].sample + 1 <= n:
                command = commands[command_index]
                command_index += 1
                if self._command(command):
                    self.result.accepted.append(command)
                else:
                    self.result.refused.append(command)
                if self.state == defs.CH_IDLE:
                    edge_pending = False
            if self.state == defs.CH_ARMED and self.ctx.start_sample == n:
                self._load_codes(self.start_memory)
                self._activate()
                edge_pending = False
            self._pending_dump_pilot = False
            applied_now = self._apply_updates(n)
            if self.state == defs.CH_ACTIVE and edge_pending:
                self._epoch_edge(n, loop, applied_now)
                edge_pending = False
            if self._pending_dump_pilot and self.stage_pending is not None and self.state == defs.CH_ACTIVE:
                self._apply_stage()
            self._note_state(n)
            if capture_index < len(capture_set) and capture_set[capture_index] == n:
                self.result.captures.append(self._capture(n))
                capture_index += 1

            # next event
            limits = [end]
            if command_index < len(commands):
                limits.append(commands[command_index].sample + 1)
            if capture_index < len(capture_set):
                limits.append(capture_set[capture_index])
            for event in self.held:
                due = event.arrival + 1 if event.arrival is not None and event.arrival >= event.due else event.due
                limits.append(max(due, n + 1))
            if self.state == defs.CH_ARMED:
                limits.append(max(self.ctx.start_sample, n + 1))
            left = None
            if self.state == defs.CH_ACTIVE:
                left = self._samples_left_in_epoch()
                if left is not None:
                    limits.append(n + left)
            stop = max(min(limits), n + 1)
            if self.tap is not None:
                self.tap.control(n, stop, self.state, self.gen)
            if self.state == defs.CH_ACTIVE:
                self._process(n, stop)
                if self.chip >= self.code_len:
                    self.chip -= self.code_len
                    edge_pending = True
                    self.epoch_first = True
            n = stop
        self.end = end
        return self.result


def run_engine(samples, channels, end, memory=None, loop=None, captures=()):
    """Run several channels. channels: dict channel -> dict(commands=[...], updates=[...])."""
    cache = CodeCache()
    results = {}
    for channel, plan in sorted(channels.items()):
        sim = ChannelSim(channel, samples, memory, cache)
        results[channel] = sim.run(end, plan.get("commands", ()), plan.get("updates", ()), captures,
                                   loop(channel) if loop else None)
    return results
