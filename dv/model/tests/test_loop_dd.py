"""Double-delta code discriminator: hand-worked updates, the ladder's choice, fall-back events and host reads."""

import dataclasses
import functools
import importlib.util
import math
import os
import random
import subprocess
import types

import pytest

from jndmodel import defs, hostreads, loop, regs, top
from jndmodel.records import DumpRecord

ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
# Last commit of release 1.0, whose loop is the reference for early-minus-late updates
RELEASE_REF = "93995af41d170b74a3486a0b4f155ac2a2d639f4"

DOC_ANGLES = [536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245, 2670163, 1335087,
              667544, 333772, 166886, 83443, 41722, 20861]
CODE_RATE = 1 << 28
LOCKED_PROMPT = (1 << 20, 0)
LOST_PROMPT = (0, 1 << 20)
V = (40_000_000, 17_000_000)
W = (-23_000_000, 31_000_000)
ZERO = (0, 0)


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def doc_magnitude(i, q):
    """Magnitude of one CORDIC vector of the loop document, from an accumulator pair (our own copy)."""
    x, y = signed32(i >> 2), signed32(q >> 2)
    if x < 0:
        x, y = -x, -y
    for step in range(len(DOC_ANGLES)):
        if y >= 0:
            x, y = x + (y >> step), y - (x >> step)
        else:
            x, y = x - (y >> step), y + (x >> step)
        x, y = signed32(x), signed32(y)
    return x


def divide(num, den):
    if den == 0:
        return 0
    value = min(abs(num) * 32768 // den, 32767)
    return value if num >= 0 else -value


def expected_dd(taps, early=1, late=3, outer_early=0, outer_late=4):
    a, b, c, d = (doc_magnitude(*taps[t]) >> 2 for t in (early, late, outer_early, outer_late))
    return divide(2 * (b - a) - (d - c), 2 * (b + a) + (d + c))


def expected_eml(taps, early=1, late=3):
    e, l = doc_magnitude(*taps[early]), doc_magnitude(*taps[late])
    return divide(l - e, l + e)


def word(k, shift):
    return (k & 0xFFFF) | (shift << 16)


def profile(early=1, late=3, outer_early=0, outer_late=4, dd_en=1, dd_count=0, cl_thr=255, kd1=1, kd2=0, kdd1=2,
            kdd2=0, loss_count=1):
    """Zero carrier gains and aiding, so CODE_OUT = CODE_RATE + K1 * e when K2 = 0 (both shifts are 16)."""
    words = [0] * 16
    words[5], words[6] = word(kd1, 16), word(kd2, 16)
    words[8] = early | (late << 4) | (6 << 8) | (outer_early << 12) | (outer_late << 16) | (dd_en << 24)
    words[9] = 32768
    words[11] = 1 | (loss_count << 8) | (dd_count << 16) | (cl_thr << 24)
    words[13] = 7680
    words[14], words[15] = word(kdd1, 16), word(kdd2, 16)
    return words


def dump(taps, prompt=LOCKED_PROMPT, first=0, warm_ladder=loop.LOCKED, sample=1000, **extra):
    fields = dict(acc=list(taps) + [prompt, prompt], sample=sample, gen=1, pilot_done=1, data_done=0, data_full=0,
                  first=first, blank_count=0, sat=0, pilot_pos=0, data_pos=0, pilot_len=1, data_len=1, wipe=1, long=1,
                  polarity=0, profile=0, carr_rate=5000, code_rate=CODE_RATE, pilot_off=0, data_off=0,
                  warm_ladder=warm_ladder, warm=1, channel=9, cfg=0, sec=(1 << 8) | (1 << 24))
    fields.update(extra)
    return DumpRecord(**fields)


class Channel:
    """One channel started warm in the locked state; run() takes one pilot dump per call."""

    def __init__(self, words, warm_ladder=loop.LOCKED):
        self.words = words
        self.state = loop.LoopState()
        self.events = []
        self.sample = 1000
        self.warm_ladder = warm_ladder

    def run(self, taps, prompt=LOCKED_PROMPT, words=None, **extra):
        first = extra.pop("first", int(not self.state.valid))
        record = dump(taps, prompt, first=first, warm_ladder=self.warm_ladder, sample=self.sample, **extra)
        self.sample += 56250
        before = len(self.events)
        update, _, self.state = loop.step(record, self.state, words or self.words, [0] * 128, self.events)
        return update, [e[0] for e in self.events[before:]]


def bit7(update):
    return (update.status >> 7) & 1


def ladder(update):
    return update.status & 3


BALANCED = [V, V, ZERO, V, V]          # a = b = c = d


# Hand-worked quotients

@pytest.mark.parametrize("a, b, c, d, value", [
    (5, 5, 5, 5, 0),
    (5, 5, 5, 0, 6553),               # num = m, den = 5m
    (5, 5, 0, 5, -6553),
    (0, 7, 7, 0, 32767),              # |num| = den = 21
    (7, 0, 0, 0, -32767),             # |num| = den = 14
    (0, 0, 0, 0, 0),                  # den = 0
    (100, 300, 50, 10, 16765),        # num = 440, den = 860
    (300, 100, 10, 50, -16765),
])
def test_double_delta_quotient_by_hand(a, b, c, d, value):
    mags = [(m << 2) + 3 for m in (a, b, c, d)]     # the two low bits drop out
    num, den = loop.double_delta(*mags)
    assert (num, den) == (2 * (b - a) - (d - c), 2 * (b + a) + (d + c))
    assert loop.quotient(num, den) == value


def test_numerator_never_exceeds_denominator():
    rng = random.Random(7)
    for _ in range(20000):
        mags = [rng.choice([0, 1, 3, 4, rng.randrange(1 << 31)]) for _ in range(4)]
        num, den = loop.double_delta(*mags)
        assert abs(num) <= den < 3 << 30


# Updates on double-delta

def test_balanced_dump_gives_zero_and_switches_to_double_delta():
    channel = Channel(profile())
    update, events = channel.run(BALANCED)
    assert update.code_rate == CODE_RATE and ladder(update) == loop.LOCKED and bit7(update) == 0
    assert events == [] and channel.state.ddu == 1


@pytest.mark.parametrize("taps, e_dd, e_eml", [
    ([V, V, ZERO, ZERO, V], -16384, -32767),     # a = c = d = m, b = 0: numDD = -2m, denDD = 4m
    ([V, ZERO, ZERO, V, V], 16384, 32767),
    ([V, ZERO, V, ZERO, V], 0, 0),
])
def test_double_delta_update_by_hand(taps, e_dd, e_eml):
    update, _ = Channel(profile(cl_thr=1)).run(taps)
    assert update.code_rate == CODE_RATE + 2 * e_dd and bit7(update) == 0
    update, _ = Channel(profile(dd_en=0)).run(taps)
    assert update.code_rate == CODE_RATE + e_eml and bit7(update) == 1


def test_double_delta_gains_and_integrator():
    taps = [(26_000_000, 0), (31_000_000, 4_000_000), V, (36_000_000, -2_000_000), (25_000_000, 1_000_000)]
    e_dd = expected_dd(taps)
    e_eml = expected_eml(taps)
    assert e_dd != 0 and e_dd != e_eml
    channel = Channel(profile(kd1=1, kd2=5, kdd1=7, kdd2=3, cl_thr=64))
    updates = [channel.run(taps)[0] for _ in range(3)]
    integrator = CODE_RATE
    for update in updates:
        integrator += 3 * e_dd
        assert update.code_rate == integrator + 7 * e_dd
        assert bit7(update) == 0


def test_full_scale_taps():
    top_value, bottom = (1 << 31) - 1, -(1 << 31)
    taps = [(bottom, bottom), (top_value, top_value), ZERO, (top_value, bottom // 3), (bottom, top_value)]
    a, b, c, d = (doc_magnitude(*taps[t]) >> 2 for t in (1, 3, 0, 4))
    assert 2 * (b + a) + (d + c) > 3 << 29
    channel = Channel(profile(cl_thr=255))
    update, _ = channel.run(taps)
    assert bit7(update) == 0
    assert update.code_rate == CODE_RATE + 2 * divide(2 * (b - a) - (d - c), 2 * (b + a) + (d + c))


def test_switch_keeps_the_integrator():
    taps = [(26_000_000, 0), (31_000_000, 4_000_000), V, (36_000_000, -2_000_000), (25_000_000, 1_000_000)]
    e_dd, e_eml = expected_dd(taps), expected_eml(taps)
    channel = Channel(profile(kd1=1, kd2=5, kdd1=7, kdd2=3, cl_thr=64, dd_count=1))
    first, _ = channel.run(taps)
    second, events = channel.run(taps)
    assert first.code_rate == CODE_RATE + 5 * e_eml + 1 * e_eml and bit7(first) == 1
    assert second.code_rate == CODE_RATE + 5 * e_eml + 3 * e_dd + 7 * e_dd and bit7(second) == 0
    assert events == []


# Code-lock test

@functools.lru_cache()
def outer_pair_with_ratio(ratio):
    """Outer vectors (E2, L2) whose scaled magnitudes satisfy d = ratio * c exactly, by search."""
    low = (8_000_000, 3_000_000)
    c = doc_magnitude(*low) >> 2
    # the CORDIC gain is about 1.6468, and the two shifts by 2 divide by 16
    guess = int(math.sqrt((ratio * c * 16 / 1.6468) ** 2 - (ratio * low[1]) ** 2))
    for x in range(guess - 3000, guess + 3000):
        if doc_magnitude(x, ratio * low[1]) >> 2 == ratio * c:
            return low, (x, ratio * low[1])
    raise AssertionError("no vector with the wanted magnitude")


@pytest.mark.parametrize("cl_thr, uses_dd", [(127, False), (128, False), (129, True), (255, True)])
def test_code_lock_threshold_edge(cl_thr, uses_dd):
    # d = 3c gives |d - c| << 8 = 512c against CL_THR * 4c, so the test passes from CL_THR = 129
    outer_early, outer_late = outer_pair_with_ratio(3)
    taps = [outer_early, (30_000_000, 0), V, (33_000_000, 0), outer_late]
    channel = Channel(profile(cl_thr=cl_thr))
    update, _ = channel.run(taps)
    want = expected_dd(taps) if uses_dd else expected_eml(taps)
    assert update.code_rate == CODE_RATE + (2 if uses_dd else 1) * want
    assert bit7(update) == int(not uses_dd) and channel.state.ddu == int(uses_dd)


@pytest.mark.parametrize("cl_thr, uses_dd", [(0, False), (1, True)])
def test_code_lock_with_equal_outer_magnitudes(cl_thr, uses_dd):
    channel = Channel(profile(cl_thr=cl_thr))
    update, _ = channel.run([W, V, ZERO, ZERO, W])
    expected = divide(-2 * (doc_magnitude(*V) >> 2), 2 * (doc_magnitude(*V) >> 2) + 2 * (doc_magnitude(*W) >> 2))
    if uses_dd:
        assert update.code_rate == CODE_RATE + 2 * expected and bit7(update) == 0
    else:
        assert update.code_rate == CODE_RATE - 32767 and bit7(update) == 1


def test_zero_outer_magnitudes_keep_early_minus_late():
    # d + c = 0 fails the code-lock test, and with all taps zero both denominators are 0
    channel = Channel(profile(cl_thr=255))
    update, _ = channel.run([ZERO] * 5)
    assert update.code_rate == CODE_RATE and bit7(update) == 1 and channel.state.ddu == 0
    update, _ = channel.run([ZERO, V, ZERO, ZERO, ZERO])
    assert update.code_rate == CODE_RATE - 32767 and bit7(update) == 1


def test_one_outer_magnitude_zero_never_chooses_double_delta():
    # |numDD| = denDD needs c = 0 or d = 0, which fails the code-lock test, so the divider never
    # saturates on a double-delta update
    channel = Channel(profile(cl_thr=255))
    for taps in ([V, V, ZERO, V, ZERO], [ZERO, V, ZERO, V, V], [V, ZERO, ZERO, V, ZERO], [ZERO, V, ZERO, ZERO, V]):
        update, _ = channel.run(taps)
        assert bit7(update) == 1 and update.code_rate == CODE_RATE + expected_eml(taps)


# Taps

def test_outer_taps_equal_to_the_inner_taps():
    taps = [ZERO, (31_000_000, 4_000_000), ZERO, (36_000_000, -2_000_000), ZERO]
    a, b = doc_magnitude(*taps[1]) >> 2, doc_magnitude(*taps[3]) >> 2
    channel = Channel(profile(outer_early=1, outer_late=3, cl_thr=255))
    update, _ = channel.run(taps)
    assert bit7(update) == 0
    assert update.code_rate == CODE_RATE + 2 * divide(b - a, 3 * (b + a))


def test_outer_taps_on_the_centre_tap():
    taps = [ZERO, (31_000_000, 4_000_000), W, (36_000_000, -2_000_000), ZERO]
    a, b, c = (doc_magnitude(*taps[t]) >> 2 for t in (1, 3, 2))
    channel = Channel(profile(outer_early=2, outer_late=2, cl_thr=1))
    update, _ = channel.run(taps)
    assert bit7(update) == 0
    assert update.code_rate == CODE_RATE + 2 * divide(2 * (b - a), 2 * (b + a) + 2 * c)


def test_outer_taps_swapped_about_the_prompt():
    taps = [(26_000_000, 0), (31_000_000, 4_000_000), V, (36_000_000, -2_000_000), (25_000_000, 1_000_000)]
    channel = Channel(profile(outer_early=4, outer_late=0, cl_thr=255))
    update, _ = channel.run(taps)
    assert update.code_rate == CODE_RATE + 2 * expected_dd(taps, outer_early=4, outer_late=0)


@pytest.mark.parametrize("field", [4, 5, 6, 7])
def test_outer_tap_fields_over_four_select_tap_four(field):
    taps = [(26_000_000, 0), (31_000_000, 4_000_000), V, (36_000_000, -2_000_000), (25_000_000, 1_000_000)]
    channel = Channel(profile(outer_early=0, outer_late=field, cl_thr=255))
    update, _ = channel.run(taps)
    assert update.code_rate == CODE_RATE + 2 * expected_dd(taps, outer_late=4)


# Ladder choice, DN and status bit 7

def test_dd_count_delays_the_switch_and_dn_counts():
    channel = Channel(profile(dd_count=3))
    seen = []
    for _ in range(5):
        update, events = channel.run(BALANCED)
        assert events == []
        seen.append((bit7(update), loop.debug_word(channel.state, 25)))
    assert seen == [(1, 0x100), (1, 0x200), (1, 0x300), (0, 0x401), (0, 0x501)]


def test_dn_saturates_and_counts_without_dd_en():
    channel = Channel(profile(dd_en=0))
    for _ in range(300):
        update, _ = channel.run(BALANCED)
        assert bit7(update) == 1
    assert channel.state.dn == 255 and loop.debug_word(channel.state, 25) == 0xFF00


def test_dn_starts_when_the_channel_becomes_locked():
    # warm sync without wipe stays in sync (DN' = 0); with wipe and the long stage it locks, but the
    # state read at that issue is sync, so early-minus-late is used
    channel = Channel(profile(dd_count=1), warm_ladder=loop.SYNC)
    update, _ = channel.run(BALANCED, wipe=0)
    assert ladder(update) == loop.SYNC and channel.state.dn == 0 and bit7(update) == 1
    update, _ = channel.run(BALANCED)
    assert ladder(update) == loop.LOCKED and channel.state.dn == 1 and bit7(update) == 1
    update, _ = channel.run(BALANCED)
    assert channel.state.dn == 2 and bit7(update) == 0


@pytest.mark.parametrize("dd_en", [0, 1])
@pytest.mark.parametrize("warm, prompt, wipe, new_state, bit", [
    (loop.PULL_IN, LOST_PROMPT, 1, loop.PULL_IN, 0),
    (loop.PHASE_LOCK, LOCKED_PROMPT, 1, loop.PHASE_LOCK, 0),
    (loop.SYNC, LOCKED_PROMPT, 0, loop.SYNC, 1),
    (loop.LOCKED, LOCKED_PROMPT, 1, loop.LOCKED, None),
])
def test_status_bit_7_in_each_ladder_state(dd_en, warm, prompt, wipe, new_state, bit):
    channel = Channel(profile(dd_en=dd_en), warm_ladder=warm)
    for _ in range(3):
        update, _ = channel.run(BALANCED, prompt=prompt, wipe=wipe)
        assert ladder(update) == new_state
        assert bit7(update) == (bit if bit is not None else 1 - dd_en)


def test_lock_loss_in_phase_lock_leaves_dn_at_zero():
    channel = Channel(profile(), warm_ladder=loop.PHASE_LOCK)
    update, events = channel.run(BALANCED, prompt=LOST_PROMPT)
    assert events == ["lock_loss"] and channel.state.dn == 0 and channel.state.ddu == 0


# Fall back

def test_fallback_on_a_failed_code_lock_test():
    channel = Channel(profile(cl_thr=64))
    update, events = channel.run(BALANCED)
    assert events == [] and bit7(update) == 0
    taps = [ZERO, V, ZERO, V, V]
    update, events = channel.run(taps)
    assert events == ["dd_fallback"] and ladder(update) == loop.LOCKED and bit7(update) == 1
    assert update.code_rate == CODE_RATE + expected_eml(taps)
    assert channel.events[-1] == ("dd_fallback", 9, channel.sample - 56250)
    update, events = channel.run(BALANCED)
    assert events == [] and bit7(update) == 0


def test_fallback_and_loss_of_lock_on_one_update():
    taps = [(26_000_000, 0), (31_000_000, 4_000_000), V, (36_000_000, -2_000_000), (25_000_000, 1_000_000)]
    channel = Channel(profile(cl_thr=255))
    channel.run(taps)
    update, events = channel.run(taps, prompt=LOST_PROMPT)
    # the update that loses lock still uses the discriminator chosen at its issue
    assert sorted(events) == ["dd_fallback", "lock_loss"]
    assert ladder(update) == loop.PULL_IN and bit7(update) == 0
    assert update.code_rate == CODE_RATE + 2 * expected_dd(taps)
    assert channel.state.ddu == 0 and channel.state.dn == 0


def test_fallback_when_a_profile_write_clears_dd_en_between_two_issues():
    words = profile()
    cleared = list(words)
    cleared[8] &= ~(1 << 24)
    table = loop.ProfileTable([(1000 + 10, 0, 8, cleared[8])], initial=[words] + [[0] * 16] * 7)
    channel_loop = loop.ChannelLoop(table, [0] * 128)
    samples = [1000 + 56250 * k for k in range(3)]
    updates = [channel_loop(dump(BALANCED, first=int(k == 0), sample=s))[0] for k, s in enumerate(samples)]
    assert [bit7(u) for u in updates] == [0, 1, 1]
    assert channel_loop.events == [("dd_fallback", 9, samples[1])]


def test_fallback_when_dd_count_rises_above_dn():
    channel = Channel(profile(dd_count=0))
    channel.run(BALANCED)
    update, events = channel.run(BALANCED, words=profile(dd_count=200))
    assert events == ["dd_fallback"] and bit7(update) == 1


@pytest.mark.parametrize("other_en, event", [(0, True), (1, False)])
def test_profile_change_of_the_channel(other_en, event):
    table = loop.ProfileTable(initial=[profile(), profile(dd_en=other_en, kdd1=4)] + [[0] * 16] * 6)
    channel_loop = loop.ChannelLoop(table, [0] * 128)
    channel_loop(dump(BALANCED, first=1, sample=1000))
    update, _ = channel_loop(dump(BALANCED, sample=60000, profile=1))
    assert bit7(update) == int(event)
    assert (channel_loop.events == [("dd_fallback", 9, 60000)]) == event


def test_pull_in_defaults_clear_ddu_and_dn():
    channel = Channel(profile(dd_count=2))
    for _ in range(4):
        update, _ = channel.run(BALANCED)
    assert channel.state.ddu == 1 and channel.state.dn == 4 and bit7(update) == 0
    update, events = channel.run(BALANCED, first=1)
    assert events == [] and bit7(update) == 1 and loop.debug_word(channel.state, 25) == 0x100
    record = dump(BALANCED, LOST_PROMPT, first=1, warm=0, sample=channel.sample)
    update, _, state = loop.step(record, channel.state, channel.words, [0] * 128, channel.events)
    assert ladder(update) == loop.PULL_IN and loop.debug_word(state, 25) == 0
    assert [e[0] for e in channel.events] == []


def test_restart_of_a_channel_on_double_delta_raises_no_event():
    channel = Channel(profile(dd_count=0))
    channel.run(BALANCED)
    record = dump(BALANCED, first=1, sample=channel.sample)
    update, _, state = loop.step(record, channel.state, channel.words, [0] * 128, channel.events)
    assert channel.events == [] and state.ddu == 1 and bit7(update) == 0


def test_data_only_dump_leaves_the_double_delta_state():
    channel = Channel(profile())
    channel.run(BALANCED)
    record = dump(BALANCED, pilot_done=0, data_done=1, data_full=1, sample=channel.sample)
    update, symbol, state = loop.step(record, channel.state, channel.words, [0] * 128, channel.events)
    assert update is None and symbol is not None and (state.ddu, state.dn) == (1, 1)


def test_debug_word_25_fields():
    state = loop.LoopState(ddu=1, dn=0xA7)
    assert loop.debug_word(state, 25) == 0xA701
    assert loop.debug_word(loop.LoopState(), 25) == 0
    assert loop.debug_word(state, 26) is None


def test_other_debug_words():
    state = loop.LoopState(valid=True, f1=-2, f2=(5 << 32) | 7, c=1 << 40, ld=-1, lp=3, ca=4, cw=5, prev=(-3, 9),
                           ladder=loop.SYNC, sync_pol=1, sync_poff=100, sync_doff=5, count=7,
                           pilot_history=(1 << 127) | 6, data_history=1 << 64)
    words = [loop.debug_word(state, w) for w in range(26)]
    assert words[:6] == [0xFFFFFFFE, 0xFFFFFFFF, 7, 5, 0, 1 << 8]
    assert words[6:8] == [None, None] and words[14:16] == [None, None]
    assert words[8:13] == [0xFFFFFFFF, 3, 4, 5, 0x0009FFFD]
    assert words[13] == 2 | (1 << 2) | (1 << 3) | (100 << 4) | (5 << 11) | (7 << 18)
    assert words[16:24] == [6, 0, 0, 1 << 31, 0, 0, 1, 0]
    assert words[24:] == [1, 0]


# Random sequences against our own reading of the rules

def random_taps(rng):
    def vector(scale):
        return rng.randint(-scale, scale), rng.randint(-scale, scale)

    base = vector(1 << 28)
    kind = rng.random()
    if kind < 0.6:
        spread = rng.choice([1 << 16, 1 << 22, 1 << 25])
        jitter = [vector(spread) for _ in range(5)]
        return [(base[0] + j[0], base[1] + j[1]) for j in jitter]
    if kind < 0.8:
        return [vector(1 << 30) for _ in range(5)]
    return [rng.choice([ZERO, base, vector(1 << 26)]) for _ in range(5)]


@pytest.mark.parametrize("seed", range(6))
def test_random_sequence_follows_the_rules(seed):
    rng = random.Random(seed)
    words = profile(kd1=rng.randint(-20, 20), kd2=rng.randint(-20, 20), kdd1=rng.randint(-20, 20),
                    kdd2=rng.randint(-20, 20), dd_count=rng.randrange(6), cl_thr=rng.randrange(256))
    channel = Channel(words)
    integrator = dn = ddu = 0
    chosen = fallbacks = 0
    for number in range(250):
        if rng.random() < 0.08:
            words = list(words)
            words[8] ^= 1 << 24
            words[11] = (words[11] & 0xFFFF) | (rng.randrange(6) << 16) | (rng.randrange(256) << 24)
        outer_early, outer_late = rng.choice([(0, 4), (0, 4), (1, 3), (2, 2), (4, 0)])
        words = list(words)
        words[8] = (words[8] & ~(0x77 << 12)) | (outer_early << 12) | (outer_late << 16)
        taps = random_taps(rng)
        lost = rng.random() < 0.04
        restart = not channel.state.valid or channel.state.ladder != loop.LOCKED
        if restart:
            integrator = dn = ddu = 0

        # our reading of the ladder's choice
        dd_en = words[8] >> 24 & 1
        dd_count, cl_thr = words[11] >> 16 & 0xFF, words[11] >> 24
        c, d = (doc_magnitude(*taps[t]) >> 2 for t in (outer_early, outer_late))
        code_lock = 256 * abs(d - c) < cl_thr * (d + c)
        select = bool(dd_en) and dn >= dd_count and code_lock
        error = expected_dd(taps, outer_early=outer_early, outer_late=outer_late) if select else expected_eml(taps)
        k1 = (words[14] if select else words[5]) & 0xFFFF
        k2 = (words[15] if select else words[6]) & 0xFFFF
        k1, k2 = k1 - (k1 >> 15 << 16), k2 - (k2 >> 15 << 16)
        integrator += k2 * error
        new_ddu = int(select and not lost)
        want_events = (["lock_loss"] if lost else []) + (["dd_fallback"] if ddu and not new_ddu else [])

        update, events = channel.run(taps, prompt=LOST_PROMPT if lost else LOCKED_PROMPT, words=words,
                                     first=int(restart))
        assert update.code_rate == CODE_RATE + integrator + k1 * error, number
        assert ladder(update) == (loop.PULL_IN if lost else loop.LOCKED), number
        assert bit7(update) == int(not lost and not new_ddu), number
        assert sorted(events) == sorted(want_events), number
        dn = 0 if lost else min(dn + 1, 255)
        ddu = new_ddu
        assert loop.debug_word(channel.state, 25) == ddu | (dn << 8), number
        chosen += select
        fallbacks += "dd_fallback" in want_events
    assert chosen > 20 and fallbacks > 2


# Early-minus-late against release 1.0

@pytest.fixture(scope="module")
def release_loop(tmp_path_factory):
    source = subprocess.run(["git", "-C", ROOT, "show", f"{RELEASE_REF}:dv/model/jndmodel/loop.py"],
                            capture_output=True, text=True, check=True).stdout
    path = tmp_path_factory.mktemp("release") / "release_loop.py"
    path.write_text(source)
    spec = importlib.util.spec_from_file_location("jndmodel.release_loop", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    assert "ddu" not in source and "outer" not in source
    return module


def random_dump(rng, first, channel):
    def pair():
        scale = rng.choice([31, 24, 12, 1])
        return rng.randint(-(1 << scale), (1 << scale) - 1), rng.randint(-(1 << scale), (1 << scale) - 1)

    prompt = rng.choice([LOCKED_PROMPT] * 6 + [(1 << 20, 1 << 14)] * 2 + [LOST_PROMPT, pair()])
    return DumpRecord(acc=[pair() for _ in range(5)] + [pair(), prompt], sample=rng.randrange(1 << 40),
                      gen=rng.randrange(256), pilot_done=int(rng.random() < 0.9), data_done=rng.randint(0, 1),
                      data_full=rng.randint(0, 1), first=first, blank_count=0, sat=rng.randrange(128),
                      pilot_pos=rng.randrange(128), data_pos=rng.randrange(128), pilot_len=rng.randrange(32),
                      data_len=rng.randrange(32), wipe=rng.randint(0, 1), long=rng.randint(0, 1),
                      polarity=rng.randint(0, 1), profile=0, carr_rate=rng.randint(-(1 << 40), 1 << 40),
                      code_rate=rng.randrange(1 << 31), pilot_off=rng.randrange(128), data_off=rng.randrange(128),
                      warm_ladder=rng.choice([loop.LOCKED] * 3 + [loop.SYNC, loop.PHASE_LOCK, loop.PULL_IN]),
                      warm=int(rng.random() < 0.8), channel=channel, cfg=rng.getrandbits(32), sec=rng.getrandbits(32))


def random_profile(rng, dd_en):
    words = [rng.getrandbits(32) for _ in range(16)]
    for index in range(8):
        words[index] = word(rng.randint(-40000, 40000), rng.randrange(20))
    words[9] = rng.randrange(50000) | (rng.randrange(6) << 16)
    words[11] = (words[11] & ~0xFFFF) | rng.randrange(1, 8) | (rng.randrange(1, 8) << 8)
    words[8] = (words[8] & ~(1 << 24)) | (dd_en << 24)
    return words


def compare_with_release(release, seed, dd_en, cl_thr=None):
    rng = random.Random(seed)
    words = random_profile(rng, dd_en)
    if cl_thr is not None:
        words[11] = (words[11] & 0xFFFF) | (rng.randrange(4) << 16) | (cl_thr << 24)
    scode = [rng.getrandbits(64) for _ in range(128)]
    new_state, old_state = loop.LoopState(), release.LoopState()
    old_fields = [f.name for f in dataclasses.fields(release.LoopState)]
    locked = 0
    for number in range(40):
        record = random_dump(rng, int(number == 0 or rng.random() < 0.03), seed % 64)
        new_events, old_events = [], []
        new = loop.step(record, new_state, words, scode, new_events)
        old = release.step(record, old_state, words, scode, old_events)
        assert new[:2] == old[:2], (seed, number)
        assert new_events == old_events, (seed, number)
        new_state, old_state = new[2], old[2]
        for name in old_fields:
            assert getattr(new_state, name) == getattr(old_state, name), (seed, number, name)
        locked += new_state.ladder == loop.LOCKED
    return locked


@pytest.mark.parametrize("block", range(4))
def test_early_minus_late_matches_release_with_dd_en_clear(release_loop, block):
    locked = sum(compare_with_release(release_loop, 1000 * block + seed, 0) for seed in range(60))
    assert locked > 500


def test_dd_en_with_a_code_lock_test_that_never_holds_matches_release(release_loop):
    locked = sum(compare_with_release(release_loop, 9000 + seed, 1, cl_thr=0) for seed in range(60))
    assert locked > 500


def test_dd_en_set_does_change_locked_updates(release_loop):
    # the comparison above must be able to fail
    differ = 0
    for seed in range(60):
        try:
            compare_with_release(release_loop, 9000 + seed, 1, cl_thr=255)
        except AssertionError:
            differ += 1
    assert differ > 10


# Host view of the fall-back event

def fake_segment(reads):
    accesses = [top.Access("R", addr, data, "OKAY", 8 * sample, sample, line=n) for n, (sample, addr, data)
                in enumerate(reads, 1)]
    return top.Segment(0, accesses)


def fake_loops(events):
    return {ch: types.SimpleNamespace(events=[e for e in events if e[1] == ch]) for ch in range(4)}


def test_fallback_count_and_channel_reads():
    events = [("dd_fallback", 2, 1000), ("lock_loss", 2, 1000), ("dd_fallback", 3, 5000), ("dd_fallback", 1, 5010)]
    lag = top.ISSUE_SAMPLES
    good = [(900, regs.REG_DD_FALLBACK_COUNT, 0), (1000 + lag + 1, regs.REG_DD_FALLBACK_COUNT, 1),
            (1050, regs.REG_DD_FALLBACK_COUNT, 1), (1050, regs.REG_DD_FALLBACK_COUNT, 0),
            (2000, regs.REG_DD_FALLBACK_CHANNEL, 2), (5005, regs.REG_DD_FALLBACK_CHANNEL, 3),
            (5005, regs.REG_DD_FALLBACK_CHANNEL, 2), (5200, regs.REG_DD_FALLBACK_CHANNEL, 1),
            (5200, regs.REG_DD_FALLBACK_CHANNEL, 3), (5200, regs.REG_DD_FALLBACK_COUNT, 3),
            (2000, regs.REG_LOCK_LOSS_COUNT, 1)]
    result = top.SegmentResult(0, 10000)
    top._check_counter_reads(fake_segment(good), {}, fake_loops(events), result)
    assert result.problems == []
    bad = [(900, regs.REG_DD_FALLBACK_COUNT, 1), (2000, regs.REG_DD_FALLBACK_COUNT, 0),
           (2000, regs.REG_DD_FALLBACK_CHANNEL, 3), (5200, regs.REG_DD_FALLBACK_CHANNEL, 2),
           (5200, regs.REG_DD_FALLBACK_COUNT, 2), (2000, regs.REG_LOCK_LOSS_COUNT, 2)]
    result = top.SegmentResult(0, 10000)
    top._check_counter_reads(fake_segment(bad), {}, fake_loops(events), result)
    assert len(result.problems) == len(bad)


def test_fallback_interrupt_bit():
    events = [("dd_fallback", 2, 1000)]
    bit = 1 << regs.INT_DD_FALLBACK
    reads = [(900, regs.REG_INT_STATUS, 0), (1200, regs.REG_INT_STATUS, bit), (1050, regs.REG_INT_STATUS, 0)]
    result = top.SegmentResult(0, 10000)
    top._check_interrupt_reads(fake_segment(reads), {}, fake_loops(events), [], [], [], result)
    assert result.problems == []
    for wrong in ((900, regs.REG_INT_STATUS, bit), (1200, regs.REG_INT_STATUS, 0)):
        result = top.SegmentResult(0, 10000)
        top._check_interrupt_reads(fake_segment([wrong]), {}, fake_loops(events), [], [], [], result)
        assert len(result.problems) == 1


def test_fallback_registers_and_interrupt():
    assert (regs.REG_DD_FALLBACK_COUNT, regs.REG_DD_FALLBACK_CHANNEL) == (0x004C, 0x0050)
    assert regs.INT_DD_FALLBACK == 22
    assert regs.INT_MASK >> 22 & 1 and regs.INT_EVENT_MASK >> 22 & 1
    assert hostreads.MASKS[regs.REG_INT_ENABLE] >> 22 & 1


def test_header_agrees_where_it_names_the_new_fields():
    header = {**defs.load(), **defs.load(regs.REGS_PATH)}
    model = {"TAPS_OUTER_EARLY_LSB": defs.TAPS_OUTER_EARLY_LSB, "TAPS_OUTER_LATE_LSB": defs.TAPS_OUTER_LATE_LSB,
             "TAPS_DD_EN": defs.TAPS_DD_EN, "LADDER_DD_COUNT_LSB": defs.LADDER_DD_COUNT_LSB,
             "LADDER_CL_THR_LSB": defs.LADDER_CL_THR_LSB, "PROF_DD_K1": defs.PROF_DD_K1, "PROF_DD_K2": defs.PROF_DD_K2,
             "DBG_WORD_DD": defs.DBG_WORD_DD, "LOOP_DBG_DD_WORD": defs.DBG_WORD_DD,
             "REG_DD_FALLBACK_COUNT": regs.REG_DD_FALLBACK_COUNT, "REG_DD_FALLBACK_CHANNEL": regs.REG_DD_FALLBACK_CHANNEL,
             "INT_DD_FALLBACK": regs.INT_DD_FALLBACK, "INT_MASK": regs.INT_MASK, "INT_EVENT_MASK": regs.INT_EVENT_MASK}
    shared = [name for name in model if name in header]
    assert [name for name in shared if header[name] != model[name]] == []
