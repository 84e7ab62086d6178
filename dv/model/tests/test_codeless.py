"""Codeless monitor model against a scalar, sample-by-sample reading of its specification."""

import math

import numpy as np
import pytest

from jndmodel import codeless, defs, regs
from jndmodel.codeless import Monitor, MonitorRecord, Write
from jndmodel.cond import CondSamples
from jndmodel.engine import TapRecord
from jndmodel.lo import COS, SIN
from jndmodel.loop import cordic

M32 = (1 << 32) - 1
M48 = (1 << 48) - 1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def synthetic_tap(count, code_len, code_rate, carr_rate, start=3, phase=0, gen=1, stops=(), rate_steps=(),
                  input_select=0):
    """An aiding channel's tap in closed form: start, optional stops (sample, restart sample, new gen)
    and carrier or code rate steps (sample, carrier rate, code rate)."""
    tap = TapRecord(count)
    active = False
    chip = frac = 0
    phi = phase
    generation = gen
    stop_at = {s: (r, g) for s, r, g in stops}
    restart_at = {}
    steps = dict((s, (c, k)) for s, c, k in rate_steps)
    new_epoch = False
    for n in range(count):
        if n in stop_at:
            active = False
            restart_at[stop_at[n][0]] = stop_at[n][1]
        if n == start or n in restart_at:
            if n in restart_at:
                generation = restart_at[n]
            active = True
            chip, frac, phi = 0, 0, phase
            new_epoch = True
        if n in steps:
            carr_rate, code_rate = steps[n]
        tap.state[n] = defs.CH_ACTIVE if active else defs.CH_IDLE
        tap.gen[n] = generation
        if not active:
            continue
        tap.phase[n] = phi
        tap.rate[n] = carr_rate
        tap.chip[n] = chip
        tap.frac[n] = frac
        tap.epoch[n] = new_epoch
        tap.input[n] = input_select
        phi = (phi + carr_rate) & M48
        total = frac + 4 * code_rate
        chip += total >> 32
        frac = total & M32
        new_epoch = chip >= code_len
        if new_epoch:
            chip -= code_len
    return tap


def random_samples(count, seed, blank_rate=0.02, amplitude=31):
    rng = np.random.default_rng(seed)
    i = rng.integers(-amplitude - 1, amplitude + 1, (4, count))
    q = rng.integers(-amplitude - 1, amplitude + 1, (4, count))
    blank = rng.random((4, count)) < blank_rate
    i[blank] = 0
    q[blank] = 0
    return CondSamples(i, q, blank)


def settled(changes):
    """BASE with some registers changed."""
    values = dict(BASE)
    values.update(changes)
    return values


def settings_writes(values, m=-2):
    return [Write(m, offset, value) for offset, value in values.items()]


class ScalarMonitor:
    """One run at a time, every rule applied in the order the specification states, one sample at a time."""

    def __init__(self, samples, tap, values, lock_losses=()):
        self.samples = samples
        self.tap = tap
        self.v = {k: value & codeless.MASKS[k] for k, value in values.items()}
        self.lock_losses = set(lock_losses)

    def reg(self, offset):
        return self.v.get(offset, 0)

    def run(self, end):
        v = self.reg
        ctrl = v(regs.MON_CTRL)
        int_len = min(max((ctrl >> 8) & 31, 1), 20)
        pll_close, sll_close = (ctrl >> 1) & 1, (ctrl >> 2) & 1
        ratio, carr_ratio = v(regs.MON_CHIP_RATIO), v(regs.MON_CARR_RATIO)
        sub = v(regs.MON_SUBCARRIER)
        half = max(sub & 63, 1)
        cos_phase = (sub >> 8) & 1
        shift = (sub >> 16) & 15
        spacing = v(regs.MON_SPACING)
        records = []
        running = False
        pending = None
        seq = 0
        for n in range(end):
            tap = self.tap
            active = tap.state[n] == defs.CH_ACTIVE
            if running and (not active or tap.gen[n] != gen):
                running = False
                pending = None
            elif running and tap.epoch[n]:
                epochs += 1
                if epochs == int_len:
                    record, update = self.finish(n, seq, gen, first, marked, sums, sat, chips, state, phi, int_len,
                                                 pll_close, sll_close)
                    records.append(record)
                    seq += 1
                    if marked:
                        running = False
                        pending = None
                    else:
                        pending = (n + defs.MON_UPDATE_DELAY, update)
                        first, marked, epochs = 0, False, 0
                        sums = [[0, 0] for _ in range(21)]
                        sat = [False] * 21
                        chips = 0
            if not running and active and tap.epoch[n]:
                running = True
                gen = int(tap.gen[n])
                phi = (int(tap.phase[n]) + (v(regs.MON_CARR_OFFSET) << 16)) & M48
                state = {"tau": 0, "rate": 0, "phase": 0}
                first, marked, epochs = 1, False, 0
                sums = [[0, 0] for _ in range(21)]
                chip_sum = [[0, 0] for _ in range(21)]
                armed = [False] * 21
                sat = [False] * 21
                chips = 0
                last = None
                pending = None
            if not running:
                continue
            if pending is not None and pending[0] == n:
                state["tau"], state["rate"] = pending[1]["tau"], pending[1]["rate"]
                phi = (phi + pending[1]["step"]) & M48
                pending = None
            if n in self.lock_losses:
                marked = True

            # derived timing
            f = ((int(tap.chip[n]) * (1 << 32) + int(tap.frac[n])) * ratio // 4096) % (1 << 32)
            pp = (f + v(regs.MON_CODE_OFFSET) + state["tau"]) % (1 << 32)
            own = (v(regs.MON_AID) >> 12) & 1
            source = (v(regs.MON_AID) >> 8) & 3 if own else int(tap.input[n])
            si, sq = int(self.samples.i[source, n]), int(self.samples.q[source, n])
            j = phi >> 43
            wi, wq = si * int(COS[j]) + sq * int(SIN[j]), sq * int(COS[j]) - si * int(SIN[j])
            if self.samples.blank[source, n]:
                wi = wq = 0
            pk = [(pp - (k - 10) * spacing) % (1 << 32) for k in range(21)]
            for k in range(21):
                ended = last is not None and pk[k] < last[k]
                if ended:
                    if armed[k]:
                        a, b = chip_sum[k][0] >> shift, chip_sum[k][1] >> shift
                        ca, cb = min(max(a, -32767), 32767), min(max(b, -32767), 32767)
                        if (ca, cb) != (a, b):
                            sat[k] = True
                        for index, term in ((0, ca * ca - cb * cb), (1, 2 * ca * cb)):
                            total = sums[k][index] + term
                            if not -(1 << 47) <= total < (1 << 47):
                                sat[k] = True
                                total = min(max(total, -(1 << 47)), (1 << 47) - 1)
                            sums[k][index] = total
                        if k == 10:
                            chips = min(chips + 1, (1 << 24) - 1)
                    else:
                        armed[k] = True
                u = (pk[k] >> 20) * half + (2048 if cos_phase else 0)
                value = 1 - 2 * ((u >> 12) & 1)
                if ended:
                    chip_sum[k] = [value * wi, value * wq]
                else:
                    for index, term in ((0, value * wi), (1, value * wq)):
                        total = chip_sum[k][index] + term
                        if not -(1 << 23) <= total < (1 << 23):
                            sat[k] = True
                            total = min(max(total, -(1 << 23)), (1 << 23) - 1)
                        chip_sum[k][index] = total
            last = pk
            rs = signed((signed(int(tap.rate[n]), 48) * carr_ratio) >> 15, 48)
            phi = (phi + rs + state["rate"]) & M48
        return records

    def finish(self, n_end, seq, gen, first, marked, sums, sat, chips, state, phi, int_len, pll_close, sll_close):
        v = self.reg
        combined = 0
        for sr, si in sums:
            combined |= (sr if sr >= 0 else -sr - 1) | (si if si >= 0 else -si - 1)
        sh = max(0, combined.bit_length() - 28)
        vectors = [(sr >> sh, si >> sh) for sr, si in sums]
        mags = [cordic(x, y)[1] for x, y in vectors]
        e_p = 0 if vectors[10] == (0, 0) else cordic(*vectors[10])[0] >> 17
        d = min(max(v(regs.MON_SLL_TAP), 1), 10)
        xs, ys = (mags[10 - d] + mags[10 + d]) >> 2, (mags[10 - d] - mags[10 + d]) >> 2
        e_s = 0 if xs == 0 else min(max(cordic(xs, ys)[0] >> 14, -32767), 32767)

        def g(e, word):
            return (e * signed(word & 0xFFFF, 16)) << ((word >> 16) & 31)

        tau, rate, phase = (0, 0, 0) if first else (state["tau"], state["rate"], state["phase"])
        step = 0
        if pll_close:
            rate = signed(rate + g(e_p, v(regs.MON_PLL_K2)), 48)
            step = signed(g(e_p, v(regs.MON_PLL_K1)), 48)
            phase = signed(phase + step, 48)
        if sll_close:
            tau = (tau + g(e_s, v(regs.MON_SLL_K1))) % (1 << 32)
        state["phase"] = phase
        m_p, m_off = mags[10], mags[0] + mags[20]
        asym = sum(mags[10 + j] - mags[10 - j] for j in range(1, 11))
        flags = 0
        if 32 * m_p < v(regs.MON_PRES_THR) * m_off:
            flags |= 1
        if v(regs.MON_ASYM_THR) and 16 * abs(asym) > v(regs.MON_ASYM_THR) * m_p:
            flags |= 2
        if m_p < v(regs.MON_POWER_MIN) * (1 << 16) // (1 << sh):
            flags |= 4
        if any(sat):
            flags |= 8
        if marked:
            flags |= 16
        record = MonitorRecord(seq, n_end, v(regs.MON_AID) & 63, gen, int_len, first, pll_close, sll_close, flags, sh,
                               chips, [s[0] for s in sums], [s[1] for s in sums], list(sat), rate, phase, tau, e_p,
                               e_s, m_p, m_off, asym, phi, mags)
        return record, {"tau": tau, "rate": rate, "step": step}


def compare(model, reference):
    assert len(model) == len(reference) and len(model) > 0
    for got, want in zip(model, reference):
        assert got.words() == want.words(), f"record {want.seq} ending on {want.n_end}"


BASE = {
    regs.MON_AID: 0, regs.MON_CHIP_RATIO: 0x0A00, regs.MON_CARR_RATIO: 0x8000, regs.MON_CODE_OFFSET: 0x1234_5678,
    regs.MON_CARR_OFFSET: 0x4000_0000, regs.MON_SPACING: 1 << 26, regs.MON_SUBCARRIER: 4,
    regs.MON_PLL_K1: 0x10_4000, regs.MON_PLL_K2: 0x05_5000, regs.MON_SLL_K1: 0x08_3000, regs.MON_SLL_TAP: 2,
    regs.MON_PRES_THR: 40, regs.MON_ASYM_THR: 9, regs.MON_POWER_MIN: 3, regs.MON_ALARM_MASK: 0x1F,
}


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_records_match_scalar_reading(seed):
    rng = np.random.default_rng(seed)
    count = 3200
    values = dict(BASE)
    values[regs.MON_CTRL] = 1 | (int(rng.integers(0, 4)) << 1) | (int(rng.integers(1, 3)) << 8)
    values[regs.MON_SUBCARRIER] = int(rng.integers(1, 13)) | (int(rng.integers(0, 2)) << 8) \
        | (int(rng.integers(0, 3)) << 16)
    values[regs.MON_SPACING] = int(rng.integers(0, 1 << 28))
    values[regs.MON_CARR_RATIO] = int(rng.integers(0x7000, 0x9000))
    values[regs.MON_SLL_TAP] = int(rng.integers(0, 12))
    # a 200-chip aiding code near 0.6 chips per sample, with a 2.5 chip ratio: 500 monitored chips per epoch
    tap = synthetic_tap(count, 200, int(0.6 * (1 << 30)) + 77, int(rng.integers(-1 << 40, 1 << 40)),
                        rate_steps=[(900, int(rng.integers(-1 << 40, 1 << 40)), int(0.61 * (1 << 30)))])
    samples = random_samples(count, seed)
    model = Monitor(samples, {0: tap}, settings_writes(values), end=count).run()
    reference = ScalarMonitor(samples, tap, values).run(count)
    compare(model.records, reference)


def test_square_clamp_and_chip_sum_saturation_set_the_flag():
    count = 4000
    samples = CondSamples(np.full((4, 46000), 31), np.full((4, 46000), -32), np.zeros((4, 46000), dtype=bool))
    # chips of about 430 samples of full-scale input need the 16-bit clamp before squaring
    values = settled({regs.MON_CTRL: 0x501, regs.MON_CHIP_RATIO: 0x0010, regs.MON_SUBCARRIER: 1})
    tap = synthetic_tap(count, 200, int(0.6 * (1 << 30)), 0)
    model = Monitor(samples, {0: tap}, settings_writes(values), end=count).run()
    compare(model.records, ScalarMonitor(samples, tap, values).run(count))
    assert all(r.sat[10] and r.flags & (1 << defs.MON_FLAG_SATURATED) for r in model.records[1:])

    # a 4,096-chip aiding code at 0.2 chips per sample with a ratio of 1/4096 gives one chip of 20,480
    # samples per epoch, which reaches the 24-bit chip sum limit; the shift keeps the squares unclamped
    count = 46000
    values = settled({regs.MON_CTRL: 0x101, regs.MON_CHIP_RATIO: 0x0001, regs.MON_SUBCARRIER: 1 | (15 << 16)})
    tap = synthetic_tap(count, 4096, int(0.2 * (1 << 30)), 0)
    model = Monitor(samples, {0: tap}, settings_writes(values), end=count).run()
    compare(model.records, ScalarMonitor(samples, tap, values).run(count))
    assert all(r.flags & (1 << defs.MON_FLAG_SATURATED) for r in model.records)
    assert max(abs(v) for r in model.records for v in r.si) <= 2 * 256 * 256


def test_integration_sum_saturates_at_48_bits():
    total, saturated = codeless.saturating_sum((1 << 47) - 10, np.array([3, 4, 5, -2], dtype=np.int64))
    assert (total, saturated) == ((1 << 47) - 3, True)
    total, saturated = codeless.saturating_sum(-(1 << 47) + 1, np.array([-4, 2], dtype=np.int64))
    assert (total, saturated) == (-(1 << 47) + 2, True)
    total, saturated = codeless.saturating_sum(5, np.array([1, -2], dtype=np.int64))
    assert (total, saturated) == (4, False)


def test_breaks_restarts_and_lock_loss():
    count = 5000
    values = settled({regs.MON_CTRL: 0x107})
    # stopped at 1210 and started again at 1500 (new generation), a generation change at 3100 on an
    # epoch, and a loss of lock reported for the dump on an epoch at 3906
    tap = synthetic_tap(count, 200, int(0.6 * (1 << 30)), 1 << 38, stops=[(1210, 1500, 2), (3100, 3100, 3)])
    samples = random_samples(count, 7)
    epochs = np.flatnonzero(tap.epoch)
    loss = int(epochs[epochs > 3800][0])
    model = Monitor(samples, {0: tap}, settings_writes(values), {0: [loss]}, end=count).run()
    reference = ScalarMonitor(samples, tap, values, [loss]).run(count)
    compare(model.records, reference)
    marked = [r for r in model.records if r.flags & (1 << defs.MON_FLAG_AID_LOCK_LOST)]
    assert len(marked) == 1 and marked[0].n_end > loss
    assert model.breaks == [1210, 3100, marked[0].n_end]
    assert marked[0].n_end in model.starts
    assert [r.gen for r in model.records if r.first] == [1, 2, 3, 3]
    # no record ends inside a stretch where the aiding channel was stopped
    assert not [r for r in model.records if 1210 <= r.n_end < 1500]


def test_writes_restart_the_run_and_loop_settings_do_not():
    count = 4200
    values = settled({regs.MON_CTRL: 0x107})
    tap = synthetic_tap(count, 200, int(0.6 * (1 << 30)), 1 << 38)
    samples = random_samples(count, 9)
    epochs = [int(e) for e in np.flatnonzero(tap.epoch)]
    # the gain write lands 20 samples before an integration end, away from any update computation
    gain_end = min(e for e in epochs if e > 2300)
    writes = settings_writes(values) + [Write(1000, regs.MON_CODE_OFFSET, 0x4000_0000),
                                        Write(gain_end - 20, regs.MON_PLL_K1, 0x10_7000),
                                        Write(3000, regs.MON_CTRL, 0x106)]
    result = Monitor(samples, {0: tap}, writes, end=count).run()
    assert result.aborts == [1002, 3002]
    restart = min(e for e in epochs if e >= 1002)
    assert result.starts == [epochs[0], restart]
    assert not result.ambiguous
    # no record ends between the abort and the restart, and none after the disable
    assert not [r for r in result.records if 1002 <= r.n_end < restart or r.n_end >= 3002]
    # a loop setting written mid-run changes the updates that follow without a restart
    before = [r for r in result.records if restart <= r.n_end < gain_end]
    after = [r for r in result.records if gain_end <= r.n_end < 3002]
    assert before and after and not any(r.first for r in after)
    assert before[-1].n_end >= gain_end - 340
    assert signed(after[0].pll_phase - before[-1].pll_phase, 48) == signed((after[0].e_p16 * 0x7000) << 16, 48)
    assert signed(before[-1].pll_phase - before[-2].pll_phase, 48) == signed((before[-1].e_p16 * 0x4000) << 16, 48)


def test_update_applies_128_samples_after_the_end():
    count = 2000
    values = settled({regs.MON_CTRL: 0x103})
    tap = synthetic_tap(count, 200, int(0.6 * (1 << 30)), 0, phase=0)
    samples = random_samples(count, 11)
    result = Monitor(samples, {0: tap}, settings_writes(values), end=count).run()
    first, second = result.records[:2]
    assert result.applies[0] == first.n_end + defs.MON_UPDATE_DELAY
    # with the aiding rate at 0 the carrier advances only by the PLL's rate after the apply, plus the step
    length = second.n_end - first.n_end
    step = signed(((first.e_p16 * 0x4000) << 16), 48)
    expected = (first.phi_end + step + first.pll_rate * (length - defs.MON_UPDATE_DELAY)) & M48
    assert second.phi_end == expected


def subcarrier(x, half, cos_phase):
    return 1.0 - 2.0 * (np.floor(x * half + (0.5 if cos_phase else 0.0)).astype(np.int64) % 2)


@pytest.mark.parametrize("half,cos_phase", [(2, False), (4, False), (6, True)])
def test_shape_follows_squared_subcarrier_correlation(half, cos_phase):
    """A noise-free component: every delay's magnitude follows the squared subcarrier correlation,
    computed here by NumPy over one chip of the sample grid."""
    count = 11000
    chip_samples = 160
    code_rate = 2.0 / chip_samples   # aiding chips per sample, monitored chip ratio 0.5
    tap = synthetic_tap(count, 64, int(round(code_rate * (1 << 30))), 0, start=0)
    spacing = 1.0 / (40 * half)
    values = settled({regs.MON_CTRL: 0x101, regs.MON_CHIP_RATIO: 0x0800, regs.MON_CODE_OFFSET: 0,
                           regs.MON_CARR_OFFSET: 0, regs.MON_SPACING: int(round(spacing * (1 << 32))),
                           regs.MON_SUBCARRIER: half | (int(cos_phase) << 8)})
    # one code value throughout, so every chip sum is the subcarrier correlation itself
    x = np.arange(count) * 4.0 * int(round(code_rate * (1 << 30))) * 0.5 / (1 << 32)
    wave = 8 * subcarrier(x % 1.0, half, cos_phase).astype(np.int64)
    samples = CondSamples(np.tile(wave, (4, 1)), np.zeros((4, count), dtype=np.int64),
                          np.zeros((4, count), dtype=bool))
    result = Monitor(samples, {0: tap}, settings_writes(values), end=count).run()
    record = result.records[1]
    expected = []
    for k in range(21):
        replica = x - (k - 10) * spacing
        chips = np.floor(replica).astype(np.int64)
        # the replica's subcarrier takes the phase to 12 bits (1/4096 chip), as the monitor does
        coarse = np.floor((replica % 1.0) * 4096) / 4096
        products = subcarrier(x % 1.0, half, cos_phase) * subcarrier(coarse, half, cos_phase)
        full = [c for c in np.unique(chips)[1:-1]]
        expected.append(np.mean([products[chips == c].sum() ** 2 for c in full]))
    expected = np.array(expected) / max(expected)
    seen = np.array(record.magnitudes, dtype=float) / max(record.magnitudes)
    assert np.max(np.abs(seen - expected)) < 0.01
    # and the sampled correlation is the triangle of a square subcarrier, (1 - 2|d|H)^2
    delays = (np.arange(21) - 10) * spacing
    assert np.max(np.abs(expected - (1 - 2 * np.abs(delays) * half) ** 2)) < 0.06


def test_discriminators_read_carrier_phase_and_delay():
    """eP16 is the carrier error in 2^-16 cycle (gain 1), eS16 is negative when the replica leads.
    Chips of 400 samples keep the sample grid well below the delays."""
    count = 26500
    chip_samples = 400
    code_rate = 2.0 / chip_samples
    tap = synthetic_tap(count, 64, int(round(code_rate * (1 << 30))), 0, start=0)
    rng = np.random.default_rng(4)
    x = np.arange(count) * code_rate * 0.5
    code = 1 - 2 * rng.integers(0, 2, int(x[-1]) + 2)
    for error, lead in ((0.05, 0.02), (-0.08, -0.02), (0.11, 0.0)):
        wave = 12.0 * code[np.floor(x).astype(np.int64)] * subcarrier(x % 1.0, 2, False) \
            * np.exp(2j * np.pi * error)
        samples = CondSamples(np.tile(np.round(wave.real).astype(np.int64), (4, 1)),
                              np.tile(np.round(wave.imag).astype(np.int64), (4, 1)),
                              np.zeros((4, count), dtype=bool))
        values = settled({regs.MON_CTRL: 0x101, regs.MON_CHIP_RATIO: 0x0800, regs.MON_CARR_OFFSET: 0,
                               regs.MON_CODE_OFFSET: int(round(lead * (1 << 32))) & M32,
                               regs.MON_SPACING: int(round((1 / 80) * (1 << 32))),
                               regs.MON_SUBCARRIER: 2 | (2 << 16), regs.MON_SLL_TAP: 4})
        record = Monitor(samples, {0: tap}, settings_writes(values), end=count).run().records[1]
        assert not record.flags & (1 << defs.MON_FLAG_SATURATED)
        # the phase of the rounded input less that of table entry 0, which the wipe-off uses here
        sent = math.atan2(round(12 * math.sin(2 * math.pi * error)), round(12 * math.cos(2 * math.pi * error)))
        expected = (sent - math.atan2(SIN[0], COS[0])) / (2 * math.pi)
        assert abs(record.e_p16 / 65536 - expected) < 0.001
        if lead > 0:
            assert record.e_s16 < -3000
        elif lead < 0:
            assert record.e_s16 > 3000
        else:
            assert abs(record.e_s16) < 1200


def test_flags_at_their_thresholds():
    monitor = Monitor(random_samples(10, 1), {}, [], end=10)
    delays = codeless.DelayState()
    magnitude_of = {}
    for k in range(21):
        delays.sr[k] = 1000 * (21 - abs(k - 10)) + (3000 if k > 10 else 0)
        magnitude_of[k] = cordic(delays.sr[k], 0)[1]
    m_p = magnitude_of[10]
    m_off = magnitude_of[0] + magnitude_of[20]
    asym = sum(magnitude_of[10 + j] - magnitude_of[10 - j] for j in range(1, 11))
    settings = codeless.Settings({regs.MON_CTRL: 0x101})
    run = {"delays": delays, "tau": 0, "pll_rate": 0, "pll_phase": 0, "first": 1, "marked": False, "gen": 1,
           "phi": 0}
    presence = 32 * m_p // m_off
    asym_edge = 16 * abs(asym) // m_p
    assert asym_edge > 0 and presence > 0
    for pres, asym_thr, power, expect in ((presence, 0, 0, 0), (presence + 1, 0, 0, 1), (0, asym_edge + 1, 0, 0),
                                          (0, asym_edge, 0, 2), (0, 0, m_p >> 16, 0),
                                          (0, 0, (m_p >> 16) + 1, 4)):
        monitor.writes = settings_writes({regs.MON_PRES_THR: pres, regs.MON_ASYM_THR: asym_thr,
                                          regs.MON_POWER_MIN: power})
        record, _ = monitor._finish(run, settings, 100, 0)
        assert record.flags == expect, (pres, asym_thr, power)


def test_record_entries_follow_the_field_layout():
    record = MonitorRecord(seq=0x1A5, n_end=0x1234_5678_9A, channel=37, gen=200, int_len=20, first=1, pll_close=1,
                           sll_close=0, flags=0x15, shift=19, chips=0xABCDE, sr=[-k for k in range(21)],
                           si=[k << 40 for k in range(21)], sat=[k == 3 for k in range(21)], pll_rate=-5,
                           pll_phase=-(1 << 40), tau=-7 & M32, e_p16=-3, e_s16=-32767, m_p=(1 << 30) - 1,
                           m_off=5, asym=-9, phi_end=(1 << 48) - 1)
    words = record.words()
    assert len(words) == 2 * defs.MON_ENTRIES
    for index in range(defs.MON_ENTRIES):
        assert words[2 * index] >> 56 == defs.REC_TYPE_MONITOR
        assert (words[2 * index] >> 48) & 0xFF == index
        assert words[2 * index + 1] >> 56 == 0xA5
    header = words[1] & ((1 << 56) - 1)
    assert words[0] & M48 == 0x1234_5678_9A
    assert header == 37 | (200 << 6) | (20 << 14) | (1 << 19) | (1 << 20) | (0x15 << 22) | (19 << 27) \
        | (0xABCDE << 32)
    assert words[2 * 3] & M48 == (-2) & M48
    assert words[2 * 4 + 1] & ((1 << 56) - 1) == (3 << 40) | (1 << 48)
    assert words[2 * 22] & M48 == (-5) & M48 and words[2 * 22 + 1] & M48 == (-(1 << 40)) & M48
    assert words[2 * 23] & M48 == (-7) & M32
    assert words[2 * 23 + 1] & ((1 << 56) - 1) == 0xFFFD | (0x8001 << 16)
    assert words[2 * 25] & M48 == (-9) & M48 and words[2 * 25 + 1] & ((1 << 56) - 1) == M48


def test_cordic_angle_of_squared_phase_is_twice_the_phase():
    for phase in np.linspace(-0.24, 0.24, 13):
        angle = 2 * math.pi * 2 * phase
        x, y = int(1e8 * math.cos(angle)), int(1e8 * math.sin(angle))
        e_p16 = cordic(x, y)[0] >> 17
        assert abs(e_p16 / 65536 - phase) < 2e-4


def test_tap_record_follows_the_channel_state_of_every_sample():
    """The tap that the monitor follows is the channel's state at the start of each sample, the
    same moment as a measurement capture: compared here with a capture on every sample, through a
    start, loop updates, a restart with an input change and a stop."""
    from jndmodel.codes import CodeMemory, e5b_like
    from jndmodel.context import make_words
    from jndmodel.engine import ChannelSim, Command, UpdateEvent
    from jndmodel.records import Update

    count = 3000
    samples = random_samples(count, 21)
    code = e5b_like(0x0A5, 0x1F3, code_len=50)
    words = make_words(code, cfg=1 << defs.CFG_INPUT_LSB, carr_rate=-(3 << 36), code_rate=int(0.37 * (1 << 30)),
                       start_frac=0x4000_0000, start_phase=0x1234_5678, start_sample=200)
    moved = list(words)
    moved[defs.CTX_CFG] = 2 << defs.CFG_INPUT_LSB
    moved[defs.CTX_CARR_RATE_LO] = 1 << 30
    commands = [Command(100, "START", words), Command(1500, "RESTART", moved), Command(2600, "STOP")]
    sim = ChannelSim(3, samples, CodeMemory())
    sim.tap = TapRecord(count)

    def loop(dump):
        return Update(channel=3, gen=dump.gen, carr_rate=dump.carr_rate + 1000, code_rate=dump.code_rate + 5000,
                      status=0), None

    result = sim.run(count, commands, captures=range(count), loop=loop)
    tap = sim.tap
    captures = {c.sample: c for c in result.captures}
    restart = [d.sample for d in result.dumps if d.sample > 1500][0]
    for n in range(count):
        capture = captures[n]
        assert (tap.state[n], tap.gen[n]) == (capture.state, capture.gen), n
        if capture.state != defs.CH_ACTIVE:
            assert not tap.epoch[n] and tap.chip[n] == 0 and tap.phase[n] == 0
            continue
        assert (int(tap.phase[n]), int(tap.rate[n]) & M48, int(tap.chip[n]), int(tap.frac[n])) \
            == (capture.phase, capture.carr_rate, capture.chip, capture.frac), n
        previous = captures[n - 1]
        if previous.state != defs.CH_ACTIVE:
            epoch = True
        else:
            step = 4 * min(previous.code_rate, defs.CODE_RATE_MAX)
            epoch = previous.chip + ((previous.frac + step) >> 32) >= 50
        assert bool(tap.epoch[n]) == epoch, n
        assert tap.input[n] == (2 if n >= restart else 1), n
    assert sum(tap.epoch) >= 17


def test_waiting_spans_run_through_writes():
    """MON_STATUS shows waiting from an abort until the next run, across further writes, and stops
    at a disable."""
    count = 3000
    values = settled({regs.MON_CTRL: 0x101})
    tap = synthetic_tap(count, 200, int(0.6 * (1 << 30)), 0)
    writes = settings_writes(values) + [Write(600, regs.MON_AID, 5), Write(900, regs.MON_SPACING, 1 << 20),
                                        Write(1400, regs.MON_AID, 0), Write(2400, regs.MON_CTRL, 0)]
    result = Monitor(random_samples(count, 3), {0: tap}, writes, end=count).run()
    restart = min(int(e) for e in np.flatnonzero(tap.epoch) if e >= 1402)
    assert result.waiting_spans == [(0, 3), (602, 902), (902, 1402), (1402, restart)]
    assert result.run_spans == [(3, 602), (restart, 2402)]
    assert not result.breaks
