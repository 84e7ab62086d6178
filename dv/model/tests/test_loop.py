"""Loop arithmetic against closed forms and the tables of the loop document."""

import math

import numpy as np
import pytest

from jndmodel import defs, loop
from jndmodel.records import DumpRecord

DOC_ANGLES = [536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245, 2670163, 1335087,
              667544, 333772, 166886, 83443, 41722, 20861]
DOC_TDB = [17, 51, 84, 115, 146, 176, 206, 234, 262, 289, 315, 341, 367, 391, 415, 439, 462, 485, 507, 529, 550, 571,
           592, 612, 632, 652, 671, 690, 708, 726, 744, 762]
DOC_LENDB = [0, 771, 1221, 1541, 1789, 1992, 2163, 2312, 2443, 2560, 2666, 2763, 2852, 2934, 3011, 3083, 3150, 3213,
             3274, 3331]


def test_tables_agree_with_their_formulas():
    assert loop.ANGLES == DOC_ANGLES
    assert loop.TDB == DOC_TDB
    assert loop.LENDB[1:] == DOC_LENDB


@pytest.mark.parametrize("seed", range(5))
def test_cordic_angle_and_magnitude(seed):
    rng = np.random.default_rng(seed)
    for _ in range(200):
        x, y = (int(v) for v in rng.integers(-(1 << 29), 1 << 29, 2))
        angle, magnitude = loop.cordic(x, y)
        true = math.atan2(y, x) / (2 * math.pi) * 2 ** 32
        error = (angle - true + 2 ** 31) % 2 ** 32 - 2 ** 31
        assert abs(error) < 2 ** 32 * 2e-5 + 64
        assert abs(magnitude - 1.6468 * math.hypot(x, y)) < 1.6468 * math.hypot(x, y) * 1e-4 + 20


def test_db_is_ten_log10_within_the_table_step():
    for value in [1, 2, 3, 31, 32, 33, 1000, 123456, 2 ** 40 + 12345]:
        assert abs(loop.db(value) - 2560 * math.log10(value)) <= 0.14 * 256


def secondary(length, seed):
    if length == 4:
        return [1, 1, 1, 0]
    return [int(c) for c in np.random.default_rng(seed).integers(0, 2, length)]


@pytest.mark.parametrize("length, true_shift, polarity", [(4, 1, 0), (20, 13, 1), (100, 57, 0), (128, 0, 1)])
def test_secondary_sync_finds_offset_and_polarity(length, true_shift, polarity):
    chips = secondary(length, length)
    ram = [0] * 128
    value = sum(c << j for j, c in enumerate(chips))
    ram[10], ram[11] = value & ((1 << 64) - 1), value >> 64
    off_p, q0 = 3, 17 % length
    history = 0
    flips = np.random.default_rng(1).random(128) < 0.05
    for j in range(128):
        chip = chips[(q0 - j + true_shift) % length] ^ polarity ^ int(flips[j])
        history |= chip << j
    job = loop.SyncJob(0, history, 0, q0, q0, off_p, 0, 5, length, length, False, 90, 0)
    found, offset_p, offset_d, found_polarity = loop.run_sync(job, ram)
    assert found and found_polarity == polarity
    assert offset_p == (off_p + true_shift) % length
    assert offset_d == offset_p % length


def test_bit_sync_finds_the_bit_edge():
    period, edge = 20, 7
    bits = [number % 2 for number in range(20)]
    history = 0
    for j in range(128):
        # entry j is the epoch j dumps ago; its position under offset 0 is q0 - j
        history |= int(bits[((40 - j + edge) // period) % 20]) << j
    job = loop.SyncJob(0, 0, history, 0, 40 % period, 0, 0, 0, 1, period, True, 0, 3)
    found, _, offset_d, _ = loop.run_sync(job, [0] * 128)
    assert found
    assert offset_d == edge % period


def dump(acc_prompt, **extra):
    fields = dict(acc=[(0, 0)] * 5 + [acc_prompt, acc_prompt], sample=1000, gen=1, pilot_done=1, data_done=1,
                  data_full=1, first=0, blank_count=0, sat=0, pilot_pos=0, data_pos=0, pilot_len=1, data_len=1, wipe=0,
                  long=0, polarity=0, profile=0, carr_rate=123456789, code_rate=1 << 28, pilot_off=0, data_off=0,
                  warm_ladder=0, warm=0, channel=5, cfg=0, sec=(1 << 8) | (1 << 24))
    fields.update(extra)
    return DumpRecord(**fields)


def profile(lock_count=3, loss_count=2):
    return [0] * 8 + [0 | (4 << 4) | (4 << 8), 32768 | (1 << 16), 1000, lock_count | (loss_count << 8), 200, 7680 | (2 << 16),
                      0, 0]


def test_pull_in_defaults_seed_the_rates_and_zero_gains_hold_them():
    update, symbol, state = loop.step(dump((40000, 0), first=1), loop.LoopState(), profile(), [0] * 128)
    assert update.carr_rate == 123456789 and update.code_rate == 1 << 28
    assert update.gen == 1 and update.channel == 5
    assert symbol is None and state.valid


def test_ladder_reaches_phase_lock_and_loses_it():
    state = loop.LoopState()
    statuses = []
    events = []
    for number in range(8):
        prompt = (40000, 100) if number < 5 else (100, 40000)
        update, _, state = loop.step(dump(prompt, first=int(number == 0)), state, profile(), [0] * 128, events)
        statuses.append(update.status & 3)
    assert statuses[:5] == [0, 0, 1, 1, 1]
    assert 0 in statuses[5:] and events and events[0][0] == "lock_loss"


def test_data_only_dump_of_a_locked_channel_gives_only_a_symbol():
    state = loop.LoopState(valid=True, ladder=loop.LOCKED)
    update, symbol, after = loop.step(dump((5, -7), pilot_done=0), state, profile(), [0] * 128)
    assert update is None and after.ladder == loop.LOCKED
    assert symbol["words"][1] == (5 & 0xFFFFFFFF) | ((-7 & 0xFFFFFFFF) << 32)
    assert symbol["words"][0] >> 56 == defs.REC_TYPE_SYMBOL
