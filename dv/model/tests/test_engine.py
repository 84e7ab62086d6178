"""Engine model against a scalar, sample-by-sample reading of the correlation rules."""

import numpy as np
import pytest

from jndmodel import codes, context, defs, engine, siggen
from jndmodel.codes import CodeDef, CodeMemory, lfsr_code, secondary_code
from jndmodel.cond import CondSamples
from jndmodel.lo import COS, SIN
from jndmodel.records import DumpRecord, Update


def random_samples(count, seed, blank_rate=0.0):
    rng = np.random.default_rng(seed)
    i = rng.integers(-32, 32, (4, count))
    q = rng.integers(-32, 32, (4, count))
    blank = rng.random((4, count)) < blank_rate
    return CondSamples(i, q, blank)


def scalar_reference(samples, words, memory, start, end):
    """One channel from START to `end`, written directly from the correlation text, one sample at a time."""
    ctx = context.Context(words)
    pilot, data = ctx.code(True), ctx.code(False)
    length = ctx.words[defs.CTX_CODE_LEN]
    pilot_chips, data_chips = lfsr_code(pilot), lfsr_code(data)
    pilot_sec, data_sec = secondary_code(pilot, memory.scode), secondary_code(data, memory.scode)
    warm = ctx.warm
    offsets = (warm["pilot_off"], warm["data_off"]) if warm["warm_en"] else (0, 0)
    wipe = warm["wipe"] if warm["warm_en"] else 0
    polarity = warm["polarity"] if warm["warm_en"] else 0
    long_stage = warm["long"] if warm["warm_en"] else 0
    phi, cycles, chip, frac = ctx.start_phase, 0, 0, ctx.start_frac
    rate = ctx.carr_rate
    code_step = 4 * min(ctx.code_rate, 0x7FFFFFFF)
    free = [0, 0]
    counts = [0, 0]
    acc = [[0, 0] for _ in range(7)]
    first_epoch = True
    dumps = []
    lens = (ctx.pilot_len, ctx.data_len) if long_stage else (1, 1)
    for n in range(start, end):
        if n > start and new_epoch:
            free = [(free[0] + 1) % pilot.sec_length, (free[1] + 1) % data.sec_length]
            counts = [counts[0] + 1, counts[1] + 1]
            pos = [(free[0] + offsets[0]) % pilot.sec_length, (free[1] + offsets[1]) % data.sec_length]
            pilot_done = counts[0] >= lens[0] or pos[0] == 0
            data_done = counts[1] >= lens[1] or pos[1] == 0
            if pilot_done or data_done:
                dumps.append((n, pilot_done, data_done, [tuple(a) for a in acc]))
            if pilot_done:
                for a in (0, 1, 2, 3, 4, 6):
                    acc[a] = [0, 0]
                counts[0] = 0
            if data_done:
                acc[5] = [0, 0]
                counts[1] = 0
        k = phi >> 43
        s_i = int(samples.i[ctx.input, n])
        s_q = int(samples.q[ctx.input, n])
        if samples.blank[ctx.input, n]:
            w_i = w_q = 0
        else:
            w_i = s_i * int(COS[k]) + s_q * int(SIN[k])
            w_q = s_q * int(COS[k]) - s_i * int(SIN[k])
        pos = [(free[0] + offsets[0]) % pilot.sec_length, (free[1] + offsets[1]) % data.sec_length]
        values = []
        for offset in ctx.tap_offsets:
            x = 64 * chip + (frac >> 26) + offset
            tap = x // 64
            if first_epoch and tap < 0:
                values.append(0)
                continue
            v = 1 - 2 * int(pilot_chips[tap % length])
            if pilot.boc:
                v *= 1 - 2 * int((x % 64) >= 32)
            if wipe:
                v *= 1 - 2 * (int(pilot_sec[pos[0]]) ^ polarity)
            values.append(v)
        half = frac >> 31
        v = 1 - 2 * int(data_chips[chip])
        if data.boc:
            v *= 1 - 2 * half
        if wipe:
            v *= 1 - 2 * (int(data_sec[pos[1]]) ^ polarity)
        values.append(v)
        v = 1 - 2 * int(pilot_chips[chip])
        if pilot.boc:
            v *= 1 - 2 * half
        if wipe:
            v *= 1 - 2 * (int(pilot_sec[pos[0]]) ^ polarity)
        values.append(v)
        for a, v in enumerate(values):
            acc[a][0] += w_i * v
            acc[a][1] += w_q * v
        phi_next = phi + rate
        cycles += phi_next >> 48
        phi = phi_next % (1 << 48)
        frac += code_step
        chip += frac >> 32
        frac &= 0xFFFFFFFF
        new_epoch = chip >= length
        if new_epoch:
            chip -= length
            first_epoch = False
    return dumps


def make_case(boc=False, wipe=False, code_rate=0.9, length=31, long_stage=0, pilot_len=1, sec_len=1):
    memory = CodeMemory()
    rng = np.random.default_rng(11)
    memory.set_secondary(3, rng.integers(0, 2, 128))
    memory.set_secondary(4, rng.integers(0, 2, 128))
    pilot = CodeDef(code_len=length, a_taps=0b10010, a_init=0b10101, a_stages=5, b_taps=0b11110, b_init=0b00111,
                    b_stages=5, boc=boc, sec_entry=3, sec_len=sec_len)
    data = CodeDef(code_len=length, a_taps=0b10010, a_init=0b01101, a_stages=5, b_taps=0b11110, b_init=0b10001,
                   b_stages=5, boc=False, sec_entry=4, sec_len=sec_len)
    warm = context.warm_word(ladder=1, pilot_off=2, data_off=1, polarity=1, wipe=int(wipe), long=long_stage)
    words = context.make_words(pilot, data, cfg=(2 << defs.CFG_INPUT_LSB) | (pilot_len << defs.CFG_PILOT_LEN_LSB)
                               | (3 << defs.CFG_DATA_LEN_LSB), taps=(-100, -31, 0, 45, 127),
                               carr_rate=-(1 << 44) + 12345, code_rate=int(code_rate * (1 << 30)),
                               start_frac=0x9000_0000, start_phase=0xFFF0_0000, start_sample=80,
                               warm=warm)
    return memory, words


@pytest.mark.parametrize("options", [
    dict(),
    dict(boc=True),
    dict(wipe=True, sec_len=5),
    dict(wipe=True, long_stage=1, pilot_len=4, sec_len=7),
    dict(code_rate=2.5),
    dict(code_rate=1.999, length=2),
])
def test_dumps_match_scalar_reference(options):
    samples = random_samples(3000, 1, blank_rate=0.05)
    memory, words = make_case(**options)
    sim = engine.ChannelSim(9, samples, memory)
    result = sim.run(3000, commands=[engine.Command(10, "START", words)])
    reference = scalar_reference(samples, words, memory, 80, 3000)
    assert len(result.dumps) == len(reference) > 3
    for dump, (sample, pilot_done, data_done, acc) in zip(result.dumps, reference):
        assert (dump.sample, dump.pilot_done, dump.data_done) == (sample, pilot_done, data_done)
        assert [tuple(a) for a in dump.acc] == acc


def test_dump_samples_follow_the_code_nco_in_closed_form():
    samples = random_samples(200000, 2)
    code = codes.e5b_like(1, 2, code_len=1023)
    rate = 0x0BA3_1234
    start_frac = 0x7654_3210
    words = context.make_words(code, code_rate=rate, start_frac=start_frac, start_sample=500)
    result = engine.ChannelSim(0, samples, CodeMemory()).run(200000, [engine.Command(0, "START", words)])
    expected = []
    k = 1
    while True:
        need = (k * 1023 << 32) - start_frac
        sample = 500 + -(-need // (4 * rate))
        if sample >= 200000:
            break
        expected.append(sample)
        k += 1
    assert [d.sample for d in result.dumps] == expected


def test_carrier_cycles_count_wraps_both_ways():
    samples = random_samples(60000, 3)
    code = codes.e5b_like(1, 2, code_len=1023)
    doppler = -2345.6
    words = context.make_words(code, carr_rate=siggen.carrier_rate_word(doppler), code_rate=1 << 29,
                               start_phase=0, start_sample=100)
    sim = engine.ChannelSim(0, samples, CodeMemory())
    result = sim.run(60000, [engine.Command(0, "START", words)], captures=[100, 30000, 59000])
    for capture in result.captures:
        elapsed = (capture.sample - 100) / siggen.SAMPLE_RATE
        cycles = capture.cycles - (1 << 32) if capture.cycles >> 31 else capture.cycles
        turns = doppler * elapsed
        # the count is the number of whole turns, rounded down, of the Doppler over the elapsed time
        assert turns - 1 < cycles <= turns + 1e-6


def test_doppler_sign_change_at_a_wrap():
    samples = random_samples(20000, 4)
    code = codes.e5b_like(1, 2, code_len=1023)
    rate = 1 << 40
    words = context.make_words(code, carr_rate=rate, code_rate=1 << 28, start_phase=0xFFFF0000, start_sample=100)
    sim = engine.ChannelSim(0, samples, CodeMemory())
    first = 100 + 0x10000 * (1 << 16) // rate + 1
    update = engine.UpdateEvent(first - defs.UPDATE_DELAY, Update(0, 1, -rate, 1 << 28))
    result = sim.run(20000, [engine.Command(0, "START", words)], [update], captures=[first - 1, first, first + 1, first + 2])
    cycles = [c.cycles for c in result.captures]
    assert cycles[0] == 0 and cycles[1] == 1
    assert cycles[2] == 0
    assert result.stale == 0 and result.late == 0


def test_start_inside_the_lead_is_refused_and_stop_frees_a_silent_channel():
    samples = random_samples(2000, 5)
    code = codes.e5b_like(1, 2, code_len=1023)
    words = context.make_words(code, code_rate=0, start_sample=100 + defs.START_LEAD - 1)
    good = context.make_words(code, code_rate=0, start_sample=100 + defs.START_LEAD)
    sim = engine.ChannelSim(0, samples, CodeMemory())
    commands = [engine.Command(100, "START", words), engine.Command(100, "START", good),
                engine.Command(400, "STOP"), engine.Command(500, "START", context.make_words(code, start_sample=700))]
    result = sim.run(2000, commands, captures=[150, 300, 450, 600, 800])
    assert result.refused == [commands[0]]
    assert [(c.state, c.gen) for c in result.captures] == [(1, 1), (2, 1), (0, 2), (1, 3), (2, 3)]
    assert result.dumps == []


def test_stop_discards_held_updates_and_a_later_one_is_stale():
    samples = random_samples(1200, 7)
    code = codes.e5b_like(1, 2, code_len=84)
    words = context.make_words(code, code_rate=1 << 30, start_sample=100)
    first_dump = 184

    def run(arrivals, stop=220):
        sim = engine.ChannelSim(0, samples, CodeMemory())
        updates = [engine.UpdateEvent(first_dump, Update(0, 1, 0x1000, 1 << 30), arrival) for arrival in arrivals]
        return sim.run(1200, [engine.Command(12, "START", words), engine.Command(stop, "STOP")], updates)

    # held at the stop: arrived in m or before
    for arrival in (200, 219, 220):
        result = run([arrival])
        assert (result.stale, result.late, result.cancelled_samples) == (0, 0, [])
    # not yet arrived: dropped as stale, also after its due sample
    for arrival in (221, 260, first_dump + defs.UPDATE_DELAY + 3):
        result = run([arrival])
        assert (result.stale, result.late) == (1, 0)
    assert run([219, 221]).stale == 1
    # an update of unknown arrival is discarded and noted
    result = run([None])
    assert result.stale == 0 and result.cancelled_samples == [221]


def test_commit_applies_at_the_next_pilot_dump_and_restart_bumps_the_generation():
    samples = random_samples(60000, 6)
    code = codes.e5b_like(1, 2, code_len=1023, sec_len=20)
    cfg = (4 << defs.CFG_PILOT_LEN_LSB) | (2 << defs.CFG_DATA_LEN_LSB)
    words = context.make_words(code, cfg=cfg, code_rate=1 << 29, start_sample=100, warm=context.warm_word(long=1))
    committed = list(words)
    committed[defs.CTX_CFG] = cfg | (3 << defs.CFG_PROFILE_LSB)
    restart = list(committed)
    restart[defs.CTX_CODE_RATE] = 3 << 28
    epoch = 2046
    sim = engine.ChannelSim(0, samples, CodeMemory())
    commands = [engine.Command(0, "START", words), engine.Command(100 + epoch * 5, "COMMIT", committed),
                engine.Command(100 + epoch * 9, "RESTART", restart)]
    result = sim.run(60000, commands)
    kinds = [(d.sample - 100, d.pilot_done, d.data_done, d.data_full, d.first, d.gen, d.profile)
             for d in result.dumps]
    assert kinds[:5] == [
        (epoch * 2, 0, 1, 1, 0, 1, 0),
        (epoch * 4, 1, 1, 1, 1, 1, 0),
        (epoch * 6, 0, 1, 1, 0, 1, 0),
        # the commit applies here and restarts the data prompt with the pilot
        (epoch * 8, 1, 1, 1, 0, 1, 0),
        (epoch * 10, 0, 1, 1, 0, 1, 3),
    ]
    # the restart applies at the pilot dump at epoch 12, which still carries the old generation
    assert kinds[5] == (epoch * 12, 1, 1, 1, 0, 1, 3)
    after = result.dumps[6]
    assert after.gen == 2 and after.code_rate == 3 << 28
    assert [d.first for d in result.dumps if d.pilot_done].count(1) == 2
    assert [d.first for d in result.dumps if d.gen == 2 and d.pilot_done][0] == 1


def test_commit_discards_a_data_integration_in_progress():
    samples = random_samples(60000, 7)
    code = codes.e5b_like(1, 2, code_len=1023, sec_len=20)
    cfg = (2 << defs.CFG_PILOT_LEN_LSB) | (3 << defs.CFG_DATA_LEN_LSB)
    words = context.make_words(code, cfg=cfg, code_rate=1 << 29, start_sample=100, warm=context.warm_word(long=1))
    epoch = 2046
    sim = engine.ChannelSim(0, samples, CodeMemory())
    result = sim.run(100 + epoch * 12, [engine.Command(0, "START", words), engine.Command(200, "COMMIT", words)])
    kinds = [(d.sample - 100, d.pilot_done, d.data_done, d.data_full) for d in result.dumps]
    # without the commit the data prompt would dump at epoch 3; the commit at epoch 2 restarts it
    assert kinds[:5] == [(epoch * 2, 1, 0, 0), (epoch * 4, 1, 0, 0), (epoch * 5, 0, 1, 1), (epoch * 6, 1, 0, 0),
                         (epoch * 8, 1, 1, 1)]


def test_packing_puts_each_field_at_its_offset():
    fields = DumpRecord(acc=[(0, 0)] * 7, sample=0, gen=0, pilot_done=0, data_done=0, data_full=0, first=0,
                        blank_count=0, sat=0, pilot_pos=0, data_pos=0, pilot_len=0, data_len=0, wipe=0, long=0,
                        polarity=0, profile=0, carr_rate=0, code_rate=0, pilot_off=0, data_off=0, warm_ladder=0,
                        warm=0, channel=0, cfg=0, sec=0)
    assert fields.pack() == 0
    probe = DumpRecord(**{**fields.to_dict(), "profile": 7})
    assert probe.pack() == 7 << defs.DR_PROFILE_LSB
    probe = DumpRecord(**{**fields.to_dict(), "acc": [(0, 0)] * 6 + [(-1, 1)]})
    assert probe.pack() == (0xFFFFFFFF << (12 * 32)) | (1 << (13 * 32))
    probe = DumpRecord(**{**fields.to_dict(), "sec": 0xFFFFFFFF})
    assert probe.pack() >> (defs.DR_W - 32) == 0xFFFFFFFF
    record = DumpRecord(**{**fields.to_dict(), "carr_rate": -5, "channel": 63, "acc": [(-7, 9)] * 7})
    assert DumpRecord.unpack(record.pack()) == record


def test_update_round_trip():
    update = Update(channel=17, gen=200, carr_rate=-(1 << 47), code_rate=0x7FFFFFFF, status=0xABCD, stage_valid=1,
                    pilot_off=127, data_off=5, polarity=1, wipe=1, long=0)
    assert Update.unpack(update.pack()) == update
    assert update.pack() >> defs.UP_W == 0


def test_saturation_sets_the_sticky_flag(monkeypatch):
    monkeypatch.setattr(engine, "ACC_MAX", 100000)
    monkeypatch.setattr(engine, "ACC_MIN", -100001)
    count = 3000
    samples = CondSamples(np.full((4, count), 31), np.zeros((4, count), dtype=np.int64), np.zeros((4, count), bool))
    code = CodeDef(code_len=1000, a_stages=0, b_stages=0)
    words = context.make_words(code, code_rate=1 << 30, start_sample=100)
    result = engine.ChannelSim(0, samples, CodeMemory()).run(count, [engine.Command(0, "START", words)])
    dump = result.dumps[0]
    assert dump.acc[6][0] == 100000
    assert dump.acc[6][1] == -31 * 1000
    assert dump.sat == 0x7F
    assert result.dumps[1].sat == 0x7F


def test_memory_code_is_taken_at_the_start_command():
    samples = random_samples(8000, 8)
    rng = np.random.default_rng(3)
    chips = rng.integers(0, 2, 640)
    before = CodeMemory()
    before.set_memory_code(100, chips)
    after = before.copy()
    after.set_memory_code(100, 1 - chips)
    writes = [(500, "M", word, after.mcode[word]) for word in range(100, 110)]
    timed = codes.TimedMemory(writes, before)
    code = CodeDef(code_len=640, a_taps=100, memory=True)
    words = context.make_words(code, code_rate=1 << 29, start_sample=300)
    early = engine.ChannelSim(0, samples, timed).run(8000, [engine.Command(200, "START", words)])
    fixed = engine.ChannelSim(0, samples, before).run(8000, [engine.Command(200, "START", words)])
    late = engine.ChannelSim(0, samples, timed).run(8000, [engine.Command(600, "START", context.make_words(
        code, code_rate=1 << 29, start_sample=700))])
    inverted = engine.ChannelSim(0, samples, after).run(8000, [engine.Command(600, "START", context.make_words(
        code, code_rate=1 << 29, start_sample=700))])
    assert [d.acc for d in early.dumps] == [d.acc for d in fixed.dumps]
    assert [d.acc for d in late.dumps] == [d.acc for d in inverted.dumps]
    assert early.dumps[0].acc != late.dumps[0].acc
