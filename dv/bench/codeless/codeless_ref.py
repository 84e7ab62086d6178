"""Reference of the codeless monitor for its unit bench, written from the
"Codeless monitor" sections of doc/interface.rst. It works on samples and
records, not on cycles."""

import numpy as np

DELAYS = 21
PROMPT = 10
UPDATE_DELAY = 256
ENTRIES = 26
TYPE_MONITOR = 0x43
ACTIVE = 2

M32 = (1 << 32) - 1
M48 = (1 << 48) - 1

ATAN = [536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245, 2670163, 1335087,
        667544, 333772, 166886, 83443, 41722, 20861]

LO_COS = [15, 14, 13, 12, 10, 7, 4, 1, -1, -4, -7, -10, -12, -13, -14, -15,
          -15, -14, -13, -12, -10, -7, -4, -1, 1, 4, 7, 10, 12, 13, 14, 15]

# Register offsets
CTRL, AID, CHIP_RATIO, CARR_RATIO, CODE_OFFSET, CARR_OFFSET, SPACING, SUBCARRIER = range(0x00, 0x20, 4)
PLL_K1, PLL_K2, SLL_K1, SLL_TAP, PRES_THR, ASYM_THR, POWER_MIN, ALARM_MASK = range(0x20, 0x40, 4)
STATUS, RECORD_COUNT, BREAK_COUNT, DROP_COUNT, REFUSED_COUNT = 0x80, 0x84, 0x88, 0x8C, 0x90
RUN_SETTINGS = range(0x00, 0x20, 4)
MASKS = {CTRL: 0x1F07, AID: 0x173F, CHIP_RATIO: 0xFFFF, CARR_RATIO: 0xFFFF, CODE_OFFSET: M32, CARR_OFFSET: M32,
         SPACING: M32, SUBCARRIER: 0x000F013F, PLL_K1: 0x1FFFFF, PLL_K2: 0x1FFFFF, SLL_K1: 0x1FFFFF, SLL_TAP: 0xF,
         PRES_THR: 0xFFFF, ASYM_THR: 0xFFFF, POWER_MIN: M32, ALARM_MASK: 0x1F}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))


def cordic(x, y):
    """Vectoring CORDIC of doc/loop.rst: (angle as signed 32-bit, magnitude)."""
    x, y = signed(x, 32), signed(y, 32)
    if x < 0:
        x, y, z = -x, -y, 1 << 31
    else:
        z = 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return signed(z, 32), x


def gain(error, register):
    k = signed(register & 0xFFFF, 16)
    s = (register >> 16) & 0x1F
    return (error * k) << s


class Tap:
    __slots__ = ("phase", "rate", "chip", "frac", "epoch", "state", "gen", "input")

    def __init__(self, phase, rate, chip, frac, epoch, state, gen, input_sel):
        self.phase, self.rate, self.chip, self.frac = phase, rate, chip, frac
        self.epoch, self.state, self.gen, self.input = epoch, state, gen, input_sel


AID_OWN_INPUT = 1 << 12


def aid_input(value):
    return (value >> 8) & 7


class Monitor:
    def __init__(self, refuse=(), num_inputs=6):
        # Records refused by the symbol FIFO, by their order since reset
        self.refuse = frozenset(refuse)
        self.num_inputs = num_inputs
        self.reset()

    def reset(self):
        self.regs = {offset: 0 for offset in MASKS}
        self.run = False
        self.abort_points = []
        self.start_wait = False
        self.start_after = 0
        self.seq = 0
        self.record_count = 0
        self.break_count = 0
        self.drop_count = 0
        self.refused_count = 0
        self.ordinal = 0
        self.last_flags = 0
        self.pending = None
        self.tag = 0
        self.marked = False
        self.state_rate = 0
        self.state_phase = 0
        self.state_tau = 0
        self.phi_next = 0
        self.log = []

    # Registers
    def write(self, offset, value, m):
        if offset not in MASKS:
            return True
        # An own input that the build does not have is refused, and the
        # register and the run stay as they were
        if offset == AID and value & AID_OWN_INPUT and aid_input(value) >= self.num_inputs:
            self.refused_count = min(self.refused_count + 1, M32)
            self.log.append(("refused", m))
            return True
        self.regs[offset] = value & MASKS[offset]
        if offset in RUN_SETTINGS:
            self.abort_points.append((m + 2) & M32)
            self.start_wait = True
            self.start_after = (m + 2) & M32
        return False

    def read(self, offset):
        if offset in MASKS:
            return self.regs[offset], False
        if offset == STATUS:
            waiting = (not self.run) and bool(self.regs[CTRL] & 1)
            return int(self.run) | (int(waiting) << 1) | (self.seq << 8) | (self.last_flags << 16), False
        if offset == RECORD_COUNT:
            return self.record_count, False
        if offset == BREAK_COUNT:
            return self.break_count, False
        if offset == DROP_COUNT:
            return self.drop_count, False
        if offset == REFUSED_COUNT:
            return self.refused_count, False
        return 0, True

    def lock_loss(self, channel):
        if self.run and channel == (self.inf[AID] & 0x3F):
            self.marked = True

    # Samples
    def _start(self, n, tap):
        self.inf = dict(self.regs)
        self.run = True
        self.epochs = 0
        self.first = True
        self.tag = (self.tag + 1) & 0xFF
        self.run_gen = tap.gen
        self.marked = False
        self.pending = None
        self.tau = 0
        self.rate_corr = 0
        self.acc_i = np.zeros(DELAYS, np.int64)
        self.acc_q = np.zeros(DELAYS, np.int64)
        self.sum_r = np.zeros(DELAYS, np.int64)
        self.sum_i = np.zeros(DELAYS, np.int64)
        self.sat = np.zeros(DELAYS, bool)
        self.armed = np.zeros(DELAYS, bool)
        self.prev = np.zeros(DELAYS, np.int64)
        self.chips = 0

    def sample(self, n, tap_of, cond):
        """Process sample n. tap_of(channel) gives that channel's Tap or None;
        cond is ((i, q, blank) x 6). Returns the record of an integration that
        ends on n, or None. The run follows the channel it started on, and a
        start looks at the channel in the registers."""
        ctrl = self.regs[CTRL]
        low = n & M32
        abort_due = any(signed(low - point, 32) >= 0 for point in self.abort_points)
        self.abort_points = [point for point in self.abort_points if signed(low - point, 32) < 0]
        start_ok = (not self.start_wait) or signed(low - self.start_after, 32) >= 0
        cont = False
        if self.run:
            tap = tap_of(self.inf[AID] & 0x3F)
            active = tap is not None and tap.state == ACTIVE
            if abort_due:
                self.log.append(("abort", n))
            elif not active or tap.gen != self.run_gen:
                self.break_count = min(self.break_count + 1, M32)
                self.log.append(("break", n))
            else:
                cont = True
        length = 0
        end = False
        if cont:
            length = clamp((self.inf[CTRL] >> 8) & 0x1F, 1, 20)
            end = tap.epoch and (self.epochs + 1 == length)
        restart = end and self.marked
        if not cont or restart:
            tap = tap_of(self.regs[AID] & 0x3F)
            active = tap is not None and tap.state == ACTIVE
        start = (not cont or restart) and bool(ctrl & 1) and start_ok and active and tap.epoch
        keep = cont and not restart
        if start_ok:
            self.start_wait = False
        apply = (keep and self.pending is not None and self.pending["tag"] == self.tag
                 and self.pending["apply"] == low)

        record = None
        if end:
            record = self._dump(n, length)
            self.epochs = 0
            self.first = False
            self.marked = False
        elif cont:
            self.epochs += int(tap.epoch)
        if restart:
            self.break_count = min(self.break_count + 1, M32)
            self.log.append(("break", n))
        if start:
            self._start(n, tap)
            self.log.append(("start", n))
            phi = (tap.phase + (self.inf[CARR_OFFSET] << 16)) & M48
        elif keep:
            phi = self.phi_next
            if apply:
                phi = (phi + self.pending["step"]) & M48
                self.tau = self.pending["tau"]
                self.rate_corr = self.pending["rate"]
                self.pending = None
        else:
            self.run = False
            self.marked = False
            return record
        self._process(tap, cond, phi, start)
        return record

    def _process(self, tap, cond, phi, start):
        inf = self.inf
        chip_ratio = inf[CHIP_RATIO]
        f = (((tap.chip << 32) + tap.frac) * chip_ratio >> 12) & M32
        pp = (f + inf[CODE_OFFSET] + self.tau) & M32
        rs = signed((signed(tap.rate, 48) * inf[CARR_RATIO]) >> 15, 48)
        self.phi_next = (phi + rs + self.rate_corr) & M48

        # Wipe-off
        input_sel = aid_input(inf[AID]) if inf[AID] & AID_OWN_INPUT else tap.input
        assert input_sel < self.num_inputs, f"run on absent input {input_sel}"
        si, sq, blank = cond[input_sel]
        j = (phi >> 43) & 31
        c, s = LO_COS[j], LO_COS[(j - 8) & 31]
        wi, wq = (0, 0) if blank else (si * c + sq * s, sq * c - si * s)

        # Delays
        k = np.arange(DELAYS, dtype=np.int64)
        spacing = inf[SPACING]
        pk = (pp - (k - PROMPT) * spacing) & M32
        boundary = np.zeros(DELAYS, bool) if start else (pk < self.prev)
        sub = inf[SUBCARRIER]
        half = (sub & 0x3F) or 1
        u = (pk >> 20) * half + (2048 if sub & 0x100 else 0)
        v = 1 - 2 * ((u >> 12) & 1)
        shift = (sub >> 16) & 0xF

        square = boundary & self.armed
        a_raw = self.acc_i >> shift
        b_raw = self.acc_q >> shift
        a = np.clip(a_raw, -32767, 32767)
        b = np.clip(b_raw, -32767, 32767)
        clamped = square & ((a != a_raw) | (b != b_raw))
        new_r = self.sum_r + np.where(square, a * a - b * b, 0)
        new_i = self.sum_i + np.where(square, 2 * a * b, 0)
        limit = 1 << 47
        over = (new_r >= limit) | (new_r < -limit) | (new_i >= limit) | (new_i < -limit)
        self.sum_r = np.clip(new_r, -limit, limit - 1)
        self.sum_i = np.clip(new_i, -limit, limit - 1)
        self.chips = min(self.chips + int(square[PROMPT]), (1 << 24) - 1)
        self.armed = self.armed | boundary

        ci, cq = v * wi, v * wq
        acc_limit = 1 << 23
        next_i = self.acc_i + ci
        next_q = self.acc_q + cq
        acc_over = ~boundary & ((next_i >= acc_limit) | (next_i < -acc_limit) |
                                (next_q >= acc_limit) | (next_q < -acc_limit))
        self.acc_i = np.where(boundary, ci, np.clip(next_i, -acc_limit, acc_limit - 1))
        self.acc_q = np.where(boundary, cq, np.clip(next_q, -acc_limit, acc_limit - 1))
        self.sat = self.sat | clamped | over | acc_over
        self.prev = pk

    def _dump(self, n, length):
        inf = self.inf
        sums_r = [int(x) for x in self.sum_r]
        sums_i = [int(x) for x in self.sum_i]
        sat = [bool(x) for x in self.sat]
        chips = self.chips
        first = self.first
        marked = self.marked
        phi_end = self.phi_next
        self.sum_r = np.zeros(DELAYS, np.int64)
        self.sum_i = np.zeros(DELAYS, np.int64)
        self.sat = np.zeros(DELAYS, bool)
        self.chips = 0

        regs = self.regs
        ored = 0
        for value in sums_r + sums_i:
            ored |= value if value >= 0 else -value - 1
        sh = max(0, ored.bit_length() - 28)
        mags = []
        ang_p = 0
        for index in range(DELAYS):
            x, y = sums_r[index] >> sh, sums_i[index] >> sh
            ang, mag = cordic(x, y)
            mags.append(mag)
            if index == PROMPT:
                ang_p = ang
                prompt_zero = x == 0 and y == 0
        ep16 = 0 if prompt_zero else ang_p >> 17
        tap = clamp(regs[SLL_TAP], 1, 10)
        m_e, m_l = mags[PROMPT - tap], mags[PROMPT + tap]
        xs, ys = (m_e + m_l) >> 2, (m_e - m_l) >> 2
        es16 = 0 if xs == 0 else clamp(cordic(xs, ys)[0] >> 14, -32767, 32767)

        base_rate = 0 if first else self.state_rate
        base_phase = 0 if first else self.state_phase
        base_tau = 0 if first else self.state_tau
        pll_close = bool(inf[CTRL] & 2)
        sll_close = bool(inf[CTRL] & 4)
        if pll_close:
            rate = (base_rate + gain(ep16, regs[PLL_K2])) & M48
            step = gain(ep16, regs[PLL_K1]) & M48
            phase = (base_phase + step) & M48
        else:
            rate = step = phase = 0
        tau = (base_tau + gain(es16, regs[SLL_K1])) & M32 if sll_close else 0
        self.state_rate, self.state_phase, self.state_tau = rate, phase, tau

        m_p = mags[PROMPT]
        m_off = mags[0] + mags[DELAYS - 1]
        asym = sum(mags[PROMPT + j] - mags[PROMPT - j] for j in range(1, 11))
        flags = 0
        if 32 * m_p < regs[PRES_THR] * m_off:
            flags |= 1
        if regs[ASYM_THR] and 16 * abs(asym) > regs[ASYM_THR] * m_p:
            flags |= 2
        if m_p < (regs[POWER_MIN] << 16) >> sh:
            flags |= 4
        if any(sat):
            flags |= 8
        if marked:
            flags |= 16

        self.pending = {"tag": self.tag, "apply": (n + UPDATE_DELAY) & M32, "tau": tau, "rate": rate, "step": step}

        header = ((inf[AID] & 0x3F) | (self.run_gen << 6) | (length << 14) | (int(first) << 19) |
                  (int(pll_close) << 20) | (int(sll_close) << 21) | (flags << 22) | (sh << 27) | (chips << 32))
        fields = [(n & M48, header)]
        for index in range(DELAYS):
            fields.append((sums_r[index] & M48, (sums_i[index] & M48) | (int(sat[index]) << 48)))
        fields.append((rate, phase))
        fields.append((tau, (ep16 & 0xFFFF) | ((es16 & 0xFFFF) << 16)))
        fields.append((m_p, m_off))
        fields.append((asym & M48, phi_end))
        seq = self.seq
        entries = []
        for index, (field0, field1) in enumerate(fields):
            word0 = (TYPE_MONITOR << 56) | (index << 48) | field0
            word1 = (seq << 56) | field1
            entries.append((word0, word1))
        self.seq = (self.seq + 1) & 0xFF
        self.record_count = min(self.record_count + 1, M32)
        # A record that the symbol FIFO refuses still uses its sequence number
        refused = self.ordinal in self.refuse
        if refused:
            self.drop_count = min(self.drop_count + 1, M32)
        self.ordinal += 1
        self.last_flags = flags
        alarm = bool(flags & regs[ALARM_MASK])
        return {"n_end": n, "entries": entries, "alarm": alarm, "flags": flags, "ep16": ep16, "es16": es16,
                "mags": mags, "tau": tau, "refused": refused}
