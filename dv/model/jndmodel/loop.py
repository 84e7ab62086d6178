"""Loop processor arithmetic: discriminators, filters, lock, C/N0, sync, ladder, updates and symbols.

Loop-level use (loop bench)::

    state = LoopState()
    update, symbol, state = step(dump, state, profile_words, scode_ram)

`profile_words` is the 16-word profile selected by the dump. `update` is an Update (None for a
data-only dump), `symbol` a dict with sample, channel and the two record words (or None). An
`events` list, when given, collects ("lock_loss" or "dd_fallback", channel, dump sample).
"""

from dataclasses import dataclass
import copy
import math

from . import defs
from .codes import TimedMemory
from .meas import symbol_words
from .records import Update

MASK64 = (1 << 64) - 1
MASK128 = (1 << 128) - 1
CORDIC_STEPS = 16
ANGLES = [round(math.atan(2.0 ** -i) * 2 ** 32 / (2 * math.pi)) for i in range(CORDIC_STEPS)]
TDB = [round(2560 * math.log10(1 + (2 * m + 1) / 64)) for m in range(32)]
LENDB = [0] + [round(2560 * math.log10(n)) for n in range(1, 21)]
PULL_IN, PHASE_LOCK, SYNC, LOCKED = range(4)
SYNC_JOB_SAMPLES = 2400


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap64(value):
    return wrap(value, 64)


def clamp(value, lo, hi):
    return lo if value < lo else hi if value > hi else value


def cordic(x, y):
    """Vectoring CORDIC: (angle as signed 32-bit, a full cycle 2^32; magnitude with the gain)."""
    x, y = wrap(x, 32), wrap(y, 32)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 31
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
        x, y = wrap(x, 32), wrap(y, 32)
    return wrap(z, 32), x


def fold(angle):
    if angle >= 1 << 30:
        return angle - (1 << 31)
    if angle < -(1 << 30):
        return angle + (1 << 31)
    return angle


def db(value):
    """256 times 10*log10(value) by the table, for value >= 1."""
    top = value.bit_length() - 1
    mantissa = (value * 32 >> top) - 32
    return 771 * top + TDB[mantissa]


def gain(error, k, s):
    return (error * k) << s


def quotient(num, den):
    """The divider: sign(num) * min(floor(|num| * 2^15 / den), 32767), and 0 for den = 0."""
    if den == 0:
        return 0
    return min(abs(num) * (1 << 15) // den, 32767) * (1 if num >= 0 else -1)


def double_delta(mag_e, mag_l, mag_e2, mag_l2):
    """(numDD, denDD) from the inner and outer magnitudes."""
    a, b, c, d = mag_e >> 2, mag_l >> 2, mag_e2 >> 2, mag_l2 >> 2
    return 2 * (b - a) - (d - c), 2 * (b + a) + (d + c)


def code_lock_test(mag_e2, mag_l2, cl_thr):
    c, d = mag_e2 >> 2, mag_l2 >> 2
    return (abs(d - c) << 8) < cl_thr * (d + c)


@dataclass
class Profile:
    words: list

    def pair(self, word):
        value = self.words[word]
        return wrap(value & 0xFFFF, 16), (value >> 16) & 0x1F

    @property
    def early(self):
        return min(self.words[8] & 7, 4)

    @property
    def late(self):
        return min((self.words[8] >> 4) & 7, 4)

    @property
    def prompt_shift(self):
        return (self.words[8] >> 8) & 0xF

    @property
    def pll_thr(self):
        return self.words[9] & 0xFFFF

    @property
    def lock_k(self):
        return (self.words[9] >> 16) & 0xF

    @property
    def fll_thr(self):
        return self.words[10] & 0xFFFF

    @property
    def lock_count(self):
        return max(self.words[11] & 0xFF, 1)

    @property
    def loss_count(self):
        return max((self.words[11] >> 8) & 0xFF, 1)

    @property
    def sync_thr(self):
        return self.words[12] & 0xFF

    @property
    def bit_thr(self):
        return (self.words[12] >> 8) & 0xFF

    @property
    def cn0_offset(self):
        return wrap(self.words[13] & 0xFFFF, 16)

    @property
    def cn0_k(self):
        return (self.words[13] >> 16) & 0xF

    @property
    def outer_early(self):
        return min((self.words[8] >> defs.TAPS_OUTER_EARLY_LSB) & 7, 4)

    @property
    def outer_late(self):
        return min((self.words[8] >> defs.TAPS_OUTER_LATE_LSB) & 7, 4)

    @property
    def dd_en(self):
        return bool((self.words[8] >> defs.TAPS_DD_EN) & 1)

    @property
    def dd_count(self):
        return (self.words[11] >> defs.LADDER_DD_COUNT_LSB) & 0xFF

    @property
    def cl_thr(self):
        return (self.words[11] >> defs.LADDER_CL_THR_LSB) & 0xFF


@dataclass
class SyncJob:
    sample: int
    pilot_history: int
    data_history: int
    q0p: int
    q0d: int
    off_p: int
    off_d: int
    entry: int
    len_p: int
    len_d: int
    bit_sync: bool
    sync_thr: int
    bit_thr: int


@dataclass
class LoopState:
    valid: bool = False
    f1: int = 0
    f2: int = 0
    c: int = 0
    seed: int = 0
    ld: int = 0
    lp: int = 0
    ca: int = 0
    cw: int = 0
    prev: tuple = None
    ladder: int = PULL_IN
    count: int = 0
    pilot_history: int = 0
    data_history: int = 0
    fill: int = 0
    sync_poff: int = 0
    sync_doff: int = 0
    sync_pol: int = 0
    job: SyncJob = None
    ddu: int = 0
    dn: int = 0


def sec_length(raw):
    return raw if 1 <= raw <= 128 else 128


def run_sync(job, scode_ram):
    """(found, pilot offset, data offset, polarity) of a sync job."""
    found = True
    offset_p, polarity = job.off_p, 0
    pilot_runs = not (job.bit_sync and job.len_p == 1)
    if pilot_runs:
        entry = job.entry
        value = int(scode_ram[2 * entry]) | (int(scode_ram[2 * entry + 1]) << 64)
        chips = [(value >> j) & 1 for j in range(job.len_p)]
        best_t, best = None, -1
        signed_best = 0
        for t in range(128, 128 + job.len_p):
            pattern = 0
            for j in range(128):
                pattern |= chips[(t - 1 - j) % job.len_p] << j
            corr = 128 - 2 * bin(job.pilot_history ^ pattern).count("1")
            if abs(corr) > best:
                best, best_t, signed_best = abs(corr), t, corr
        found = found and best >= job.sync_thr
        polarity = 1 if signed_best < 0 else 0
        offset_p = (job.off_p + best_t - 1 - job.q0p) % job.len_p
    if job.bit_sync:
        transitions = [((job.data_history >> j) ^ (job.data_history >> (j + 1))) & 1 for j in range(127)]
        best_t, best = None, -1
        for t in range(128, 128 + job.len_d):
            total = sum(transitions[j] for j in range(127) if (t - 1 - j) % job.len_d == 0)
            if total > best:
                best, best_t = total, t
        found = found and best >= job.bit_thr
        offset_d = (job.off_d + best_t - 1 - job.q0d) % job.len_d
    else:
        offset_d = offset_p % job.len_d
    return found, offset_p, offset_d, polarity


def _pull_in_defaults(state, dump):
    state.valid = True
    state.f1 = 0
    state.f2 = dump.carr_rate << 16
    state.c = dump.code_rate << 16
    state.seed = dump.carr_rate
    state.ld = state.lp = state.ca = state.cw = 0
    state.prev = None
    state.pilot_history = state.data_history = state.fill = 0
    state.count = 0
    state.ddu = state.dn = 0
    if dump.warm:
        state.ladder = dump.warm_ladder
        state.sync_poff, state.sync_doff, state.sync_pol = dump.pilot_off, dump.data_off, dump.polarity
    else:
        state.ladder = PULL_IN
        state.sync_poff, state.sync_doff, state.sync_pol = dump.pilot_off, dump.data_off, 0
    state.job = None


def _symbol(dump):
    sat = (dump.sat >> defs.ACC_DATA_PROMPT) & 1
    return {"sample": dump.sample, "channel": dump.channel, "words": symbol_words(dump, sat, dump.polarity)}


def step(dump, state, profile_words, scode_ram, events=None):
    """One dump through the loop. Returns (update or None, symbol or None, new state)."""
    state = copy.deepcopy(state)
    full_data = dump.data_done and dump.data_full
    if not dump.pilot_done:
        if state.valid and state.ladder == LOCKED and full_data:
            return None, _symbol(dump), state
        return None, None, state
    if dump.first or not state.valid:
        _pull_in_defaults(state, dump)
    profile = Profile([int(w) & 0xFFFFFFFF for w in profile_words])
    ladder = state.ladder
    len_p = sec_length((dump.sec >> defs.SEC_PILOT_LEN_LSB) & 0xFF)
    len_d = sec_length((dump.sec >> defs.SEC_DATA_LEN_LSB) & 0xFF)
    entry = (dump.sec >> defs.SEC_PILOT_IDX_LSB) & 0x3F
    bit_sync = bool((dump.cfg >> defs.CFG_BIT_SYNC) & 1)

    # discriminators
    prompt_i, prompt_q = dump.acc[defs.ACC_PILOT_PROMPT]
    ang_p, _ = cordic(prompt_i >> 2, prompt_q >> 2)
    _, mag_e = cordic(dump.acc[profile.early][0] >> 2, dump.acc[profile.early][1] >> 2)
    _, mag_l = cordic(dump.acc[profile.late][0] >> 2, dump.acc[profile.late][1] >> 2)
    i16 = clamp(prompt_i >> profile.prompt_shift, -32767, 32767)
    q16 = clamp(prompt_q >> profile.prompt_shift, -32767, 32767)
    four_quadrant = dump.wipe and not (bit_sync and len_p == 1)
    e_p16 = (ang_p if four_quadrant else fold(ang_p)) >> 16
    fll_runs = ladder == PULL_IN and state.prev is not None
    e_f16 = 0
    if fll_runs:
        prev_i, prev_q = state.prev
        dot = prev_i * i16 + prev_q * q16
        cross = prev_i * q16 - prev_q * i16
        ang_f, _ = cordic(dot >> 2, cross >> 2)
        e_f16 = fold(ang_f) >> 16
    e_eml = quotient(mag_l - mag_e, mag_l + mag_e)
    _, mag_e2 = cordic(dump.acc[profile.outer_early][0] >> 2, dump.acc[profile.outer_early][1] >> 2)
    _, mag_l2 = cordic(dump.acc[profile.outer_late][0] >> 2, dump.acc[profile.outer_late][1] >> 2)
    num_dd, den_dd = double_delta(mag_e, mag_l, mag_e2, mag_l2)
    e_dd = quotient(num_dd, den_dd)
    code_lock = code_lock_test(mag_e2, mag_l2, profile.cl_thr)

    # discriminator choice
    dd_select = profile.dd_en and ladder == LOCKED and state.dn >= profile.dd_count and code_lock
    e_c = e_dd if dd_select else e_eml

    # carrier filter
    kp1, sp1 = profile.pair(0)
    kp2, sp2 = profile.pair(1)
    kp3, sp3 = profile.pair(2)
    kf1, sf1 = profile.pair(3)
    kf2, sf2 = profile.pair(4)
    state.f1 = wrap64(state.f1 + gain(e_p16, kp3, sp3) + gain(e_f16, kf2, sf2))
    state.f2 = wrap64(state.f2 + state.f1 + gain(e_p16, kp2, sp2) + gain(e_f16, kf1, sf1))
    carr_out = wrap64(state.f2 + gain(e_p16, kp1, sp1)) >> 16

    # code filter
    kd1, sd1 = profile.pair(defs.PROF_DD_K1 if dd_select else 5)
    kd2, sd2 = profile.pair(defs.PROF_DD_K2 if dd_select else 6)
    aid_k, aid_shift = profile.pair(7)
    dcarr = clamp((carr_out - state.seed) >> 8, -(1 << 31), (1 << 31) - 1)
    aid = (dcarr * aid_k) >> aid_shift
    state.c = wrap64(state.c + gain(e_c, kd2, sd2))
    code_out = clamp((wrap64(state.c + gain(e_c, kd1, sd1)) >> 16) + aid, 0, 0x7FFFFFFF)

    # lock detectors and C/N0
    def lowpass(s, x, k):
        return wrap(s + ((x - s) >> k), 32)

    nbd = i16 * i16 - q16 * q16
    nbp = i16 * i16 + q16 * q16
    state.ld = lowpass(state.ld, nbd, profile.lock_k)
    state.lp = lowpass(state.lp, nbp, profile.lock_k)
    state.ca = lowpass(state.ca, abs(i16) << 8, profile.cn0_k)
    state.cw = lowpass(state.cw, nbp, profile.cn0_k)
    pll_ind = ((state.ld >> 15) << 16) > profile.pll_thr * (state.lp >> 15)
    fll_ind = fll_runs and abs(e_f16) < profile.fll_thr
    ps = (state.ca >> 8) ** 2
    pn = max(state.cw - ps, 1)
    length = 1 if not dump.long else min(max(dump.pilot_len, 1), 20)
    c256 = db(max(ps, 1)) - db(pn) - LENDB[length] + profile.cn0_offset
    cn0 = clamp((c256 + 32) >> 6, 0, 255)

    # ladder
    new = ladder
    lost = False
    if ladder == PULL_IN:
        state.count = min(state.count + 1, 255) if pll_ind else 0
        if state.count >= profile.lock_count:
            new = PHASE_LOCK
            state.count = 0
            state.pilot_history = state.data_history = state.fill = 0
    else:
        state.count = min(state.count + 1, 255) if not pll_ind else 0
        if state.count >= profile.loss_count:
            lost = True
            new = PULL_IN
            state.count = 0
            state.pilot_history = state.data_history = state.fill = 0
            state.prev = None
            state.job = None
            state.sync_pol = 0
            if events is not None:
                events.append(("lock_loss", dump.channel, dump.sample))
        elif ladder == PHASE_LOCK:
            result = None
            if state.job is not None:
                result = run_sync(state.job, scode_ram)
                state.job = None
            if result is not None and result[0]:
                new = SYNC
                state.sync_poff, state.sync_doff, state.sync_pol = result[1], result[2], result[3]
            else:
                state.pilot_history = ((state.pilot_history << 1) | (1 if prompt_i < 0 else 0)) & MASK128
                data_i = dump.acc[defs.ACC_DATA_PROMPT][0]
                state.data_history = ((state.data_history << 1) | (1 if data_i < 0 else 0)) & MASK128
                state.fill = min(state.fill + 1, 128)
                if state.fill == 128:
                    state.job = SyncJob(dump.sample, state.pilot_history, state.data_history, dump.pilot_pos,
                                        dump.data_pos, dump.pilot_off, dump.data_off, entry, len_p, len_d, bit_sync,
                                        profile.sync_thr, profile.bit_thr)
        elif ladder == SYNC:
            if dump.wipe and dump.long:
                new = LOCKED
    state.ladder = new
    if not lost:
        state.prev = (i16, q16)

    # double-delta state and fallback
    was_dd = state.ddu
    state.dn = min(state.dn + 1, defs.DN_MAX) if new == LOCKED else 0
    state.ddu = int(dd_select and new == LOCKED)
    if was_dd and not state.ddu and events is not None:
        events.append(("dd_fallback", dump.channel, dump.sample))

    # update and symbol
    if new in (SYNC, LOCKED):
        stage = (state.sync_poff, state.sync_doff, state.sync_pol, 1, 1)
    else:
        stage = (dump.pilot_off, dump.data_off, 0, 0, 0)
    in_dump = (dump.pilot_off, dump.data_off, dump.polarity, dump.wipe, dump.long)
    status = (new | (int(pll_ind) << 2) | (int(fll_ind) << 3) | (stage[2] << 4) | (stage[3] << 5)
              | (stage[4] << 6) | (int(new == SYNC or (new == LOCKED and not state.ddu)) << 7) | (cn0 << 8))
    update = Update(channel=dump.channel, gen=dump.gen, carr_rate=carr_out, code_rate=code_out, status=status,
                    stage_valid=int(stage != in_dump), pilot_off=stage[0], data_off=stage[1], polarity=stage[2],
                    wipe=stage[3], long=stage[4])
    symbol = _symbol(dump) if (full_data and new == LOCKED) else None
    return update, symbol, state


def debug_word(state, word):
    """Word of the loop-state debug window that the state alone gives, or None."""
    mask32 = 0xFFFFFFFF
    if word < 6:
        value = (state.f1, state.f2, state.c)[word // 2]
        return (value >> (32 * (word % 2))) & mask32
    if 8 <= word <= 11:
        return (state.ld, state.lp, state.ca, state.cw)[word - 8] & mask32
    if word == 12 and state.prev is not None:
        return (state.prev[0] & 0xFFFF) | ((state.prev[1] & 0xFFFF) << 16)
    if word == 13:
        return (state.ladder | (int(state.prev is not None) << 2) | (state.sync_pol << 3) | (state.sync_poff << 4)
                | (state.sync_doff << 11) | (state.count << 18))
    if 16 <= word <= 23:
        history = state.pilot_history if word < 20 else state.data_history
        return (history >> (32 * ((word - 16) % 4))) & mask32
    if word == 24:
        return int(state.valid)
    if word == defs.DBG_WORD_DD:
        return state.ddu | (state.dn << 8)
    return None


class ProfileTable:
    """Profile words over time: writes (sample m, profile, word, value) take effect after m."""

    def __init__(self, writes=(), initial=None):
        self.writes = sorted(writes, key=lambda w: w[0])
        self.initial = initial or [[0] * 16 for _ in range(defs.NUM_PROFILES)]

    def at(self, profile, sample):
        words = list(self.initial[profile])
        for m, p, word, value in self.writes:
            if m >= sample:
                break
            if p == profile:
                words[word] = value
        return words


class ChannelLoop:
    """Loop callable for one channel of ChannelSim.run: keeps the loop state across dumps."""

    def __init__(self, profiles, scode_ram, events=None):
        """scode_ram: the secondary-code words, or an object whose at(sample) gives the RAM contents then."""
        self.profiles = profiles
        self.scode = scode_ram
        self.state = LoopState()
        self.events = events if events is not None else []
        self.updates = []

    def __call__(self, dump):
        words = self.profiles.at(dump.profile, dump.sample)
        scode = self.scode.at(dump.sample).scode if hasattr(self.scode, "at") else self.scode
        update, symbol, self.state = step(dump, self.state, words, scode, self.events)
        return update, symbol


def factory(channel, host):
    """Loop for the top-level replay, from the host's profile writes and secondary-code RAM."""
    return ChannelLoop(ProfileTable(host.profile_writes), TimedMemory(host.memory_log))
