"""Pulse blanker: the steps of the specification, the floating-point reference and DME pulse pairs."""

import math

import numpy as np

from jndmodel import blanker, codes, context, defs, engine, regs, siggen
from jndmodel.blanker import Blanker, BlankerWrite
from jndmodel.codes import CodeMemory
from jndmodel.cond import CondSamples

RATE = 10.23e6 / siggen.SAMPLE_RATE
DELAY = defs.BLANK_DELAY
THRESHOLD_8 = 8 << defs.BLANK_THRESHOLD_FRAC


def ctrl(enable=1, shift=4, window=0, train=0):
    return (enable << regs.BLANK_EN) | (train << regs.BLANK_TRAIN) | (shift << regs.BLANK_SHIFT_LSB) \
        | (window << regs.BLANK_WINDOW_LSB)


def guard(pre, post):
    return (pre << regs.BLANK_PRE_LSB) | (post << regs.BLANK_POST_LSB)


def setup(period=0, shift=4, pre=0, post=0, floor=None, threshold=THRESHOLD_8, window=0):
    writes = [BlankerWrite(period, regs.BLANK_THRESHOLD, threshold),
              BlankerWrite(period, regs.BLANK_GUARD, guard(pre, post))]
    if floor is not None:
        writes.append(BlankerWrite(period, regs.BLANK_FLOOR, floor))
    writes.append(BlankerWrite(period, regs.BLANK_CTRL, ctrl(1, shift, window)))
    return writes


def constant(count, value=1):
    return np.full(count, value, dtype=np.int64), np.full(count, value, dtype=np.int64), np.zeros(count, bool)


def test_pulse_pairs_have_the_asked_duty_and_spacing():
    count = 2_000_000
    pulses = blanker.dme_pairs(count, peak_power=100.0, duty=0.03, seed=3)
    above = np.abs(pulses) >= 0.5 * 10.0
    assert abs(above.mean() - 0.03) < 0.006
    # only overlapping pairs rise above the single-pulse peak
    assert (np.abs(pulses) > 10.01).mean() < 0.002
    assert np.abs(pulses).max() > 9.9


def test_disabled_blanker_is_a_delay():
    rng = np.random.default_rng(1)
    count = 2000
    x_i = rng.integers(-32, 32, count)
    x_q = rng.integers(-32, 32, count)
    flag = rng.random(count) < 0.05
    y_i, y_q, y_flag, trace = Blanker().run(x_i, x_q, flag, count, [BlankerWrite(0, regs.BLANK_THRESHOLD, 1)])
    assert (y_flag[:DELAY]).all()
    assert (y_flag[DELAY:] == flag[:-DELAY]).all()
    kept = ~flag[:-DELAY]
    assert (y_i[DELAY:][kept] == x_i[:-DELAY][kept]).all() and (y_q[DELAY:][kept] == x_q[:-DELAY][kept]).all()
    assert (y_i[y_flag] == 0).all() and (y_q[y_flag] == 0).all()
    assert trace.count[-1] == 0 and trace.crossings == 0


def test_one_crossing_blanks_from_pre_to_post():
    count, at, pre, post, shift = 1200, 500, 5, 7, 4
    x_i, x_q, flag = constant(count)
    x_i[at] = x_q[at] = 20
    floor = 2 << shift
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, setup(0, shift, pre, post, floor))
    blanked = np.nonzero(y_flag[DELAY:])[0]
    assert list(blanked) == list(range(at - pre, at + post + 1))
    assert trace.crossings == 1 and trace.count[-1] == pre + post + 1
    # every sample left has the floor's own power, so the estimate never moves
    assert (trace.floor == floor).all()


def test_threshold_is_compared_by_multiplication():
    count, shift = 800, 3
    floor = 10 << shift
    for spike, crosses in (((8, 4), False), ((9, 0), True)):
        # power 80 is exactly 8.0 times the floor of 10 and does not cross, 81 does
        x_i, x_q, flag = constant(count, 0)
        x_i[:], x_q[:] = 3, 1
        x_i[300], x_q[300] = spike
        _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, setup(0, shift, 0, 0, floor))
        assert y_flag[300 + DELAY] == crosses and trace.crossings == int(crosses)


def test_windows_merge_and_a_guard_write_does_not_cut_a_running_window():
    count, shift = 1500, 4
    x_i, x_q, flag = constant(count)
    x_i[400] = x_q[400] = 20
    x_i[420] = x_q[420] = 20
    writes = setup(0, shift, 10, 30, 2 << shift)
    # the post-guard of the second crossing runs from 421 to 450; a write in 430 sets no guards
    writes.append(BlankerWrite(430, regs.BLANK_GUARD, guard(0, 0)))
    x_i[700] = x_q[700] = 20
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    blanked = list(np.nonzero(y_flag[DELAY:])[0])
    assert blanked == list(range(390, 451)) + [700]
    assert trace.count[-1] == 62


def test_floor_settles_on_the_first_value_at_or_above_the_mean():
    count, shift, power = 3000, 5, 18
    x_i, x_q, flag = constant(count, 3)
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, 0x3FF), BlankerWrite(200, regs.BLANK_CTRL, ctrl(1, shift, train=1))]
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    final = int(trace.floor[-1])
    assert power << shift <= final <= (power << shift) + power - 1
    assert (trace.floor[-500:] == final).all() and not y_flag[DELAY:].any()


def test_floor_follows_the_mean_power_of_noise():
    rng = np.random.default_rng(5)
    count, shift = 40000, 8
    x_i = np.clip(np.round(rng.normal(0, 4, count)), -32, 31).astype(np.int64)
    x_q = np.clip(np.round(rng.normal(0, 4, count)), -32, 31).astype(np.int64)
    writes = setup(0, shift, 0, 0, 0, threshold=0x3FF)
    writes.append(BlankerWrite(0, regs.BLANK_CTRL, ctrl(1, shift, train=1)))
    _, _, _, trace = Blanker().run(x_i, x_q, np.zeros(count, bool), count, writes)
    mean = float(np.mean(x_i ** 2 + x_q ** 2))
    assert abs(trace.floor[-1] / (1 << shift) / mean - 1) < 0.15


def test_training_holds_off_crossings_for_four_time_constants():
    count, shift, start = 900, 4, 300
    x_i, x_q, flag = constant(count, 2)
    for at in (start, start + 63, start + 64, 500):
        x_i[at] = x_q[at] = 20
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, THRESHOLD_8),
              BlankerWrite(start, regs.BLANK_CTRL, ctrl(1, shift, train=1))]
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    length = 4 << shift
    assert list(np.nonzero(trace.training)[0]) == list(range(start, start + length - 1))
    # the estimate learns from the samples presented during training, so the spikes after it cross
    assert list(np.nonzero(y_flag[DELAY:])[0]) == [start + 64, 500]
    assert abs(trace.floor[start + length] / (8 << shift) - 1) < 0.05


def test_upstream_blanked_samples_never_cross_nor_feed_the_floor_but_are_counted_in_a_window():
    count, shift = 1000, 4
    x_i, x_q, flag = constant(count)
    x_i[300:305] = 25
    flag[300:305] = True
    flag[598] = True
    x_i[600] = x_q[600] = 20
    floor = 2 << shift
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, setup(0, shift, 3, 0, floor))
    assert trace.crossings == 1
    assert list(np.nonzero(y_flag[DELAY:])[0]) == [300, 301, 302, 303, 304, 597, 598, 599, 600]
    assert trace.count[-1] == 4 and (trace.floor == floor).all()


def test_count_saturates_with_one_event():
    count, shift = 700, 4
    x_i, x_q, flag = constant(count)
    x_i[200] = x_q[200] = 20
    writes = setup(0, shift, 0, 9, 2 << shift)
    writes.append(BlankerWrite(5, regs.BLANK_COUNT, blanker.COUNT_MAX - 3))
    _, _, _, trace = Blanker().run(x_i, x_q, flag, count, writes)
    assert trace.count[-1] == blanker.COUNT_MAX
    assert trace.saturation_events == [200 + 2 + DELAY]


def test_duty_windows_count_blanked_samples_and_restart_on_a_control_write():
    count, shift, window = 3000, 4, 8
    x_i, x_q, flag = constant(count)
    for at in (50, 300, 700, 710):
        x_i[at] = x_q[at] = 20
    writes = setup(0, shift, 2, 2, 2 << shift, window=window)
    writes.append(BlankerWrite(1000, regs.BLANK_CTRL, ctrl(1, shift, window)))
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    own = y_flag & (np.arange(count) >= DELAY)
    for end in [255, 511, 767] + [1000 + 256 * j - 1 for j in range(1, 8)]:
        assert trace.duty[end] == own[end - 255:end + 1].sum()
    assert trace.duty_seq[999] == 3 and trace.duty_seq[1255] == 4
    assert trace.duty[767] == 0 and trace.duty[1255] == own[1000:1256].sum()


def test_floating_reference_follows_the_same_rules():
    rng = np.random.default_rng(9)
    count, shift = 60000, 8
    noise = rng.normal(0, 4, count) + 1j * rng.normal(0, 4, count)
    pulses = blanker.dme_pairs(count, peak_power=100 * 32, duty=0.03, seed=4)
    total = noise + pulses
    x_i = np.clip(np.round(total.real), -32, 31).astype(np.int64)
    x_q = np.clip(np.round(total.imag), -32, 31).astype(np.int64)
    writes = setup(0, shift, 20, 20, 32 << shift)
    exact = Blanker().run(x_i, x_q, np.zeros(count, bool), count, writes)
    reference = Blanker(exact=False).run(x_i, x_q, np.zeros(count, bool), count, writes)
    # the integer estimate drops the fraction of S/2^k, so it stays up to 2^k above the float one
    difference = exact[3].floor.astype(float) - reference[3].floor
    assert difference.min() > -1 and difference.max() < (1 << shift) + 1
    assert (exact[2] != reference[2]).mean() < 0.002
    assert 0.03 < exact[2][DELAY:].mean() < 0.15


def prompts(values, blank, code):
    fe_i, fe_q = siggen.quantize(values)
    count = len(values)
    samples = CondSamples(np.tile(2 * fe_i, (4, 1)), np.tile(2 * fe_q, (4, 1)), np.tile(blank, (4, 1)))
    words = context.make_words(code, code_rate=siggen.code_rate_word(RATE), start_sample=0)
    result = engine.ChannelSim(0, samples, CodeMemory()).run(count, [engine.Command(-100, "START", words)])
    return [complex(*d.acc[6]) for d in result.dumps]


def test_floating_blanker_restores_the_prompt_snr():
    code = codes.e5b_like(0x321, 0x0F0, code_len=1023)
    count = 562_500
    signal = siggen.Signal([siggen.Component(code)], chip_rate=RATE, cn0=52.0)
    clean = siggen.render([signal], count, noise_sigma=2.0, seed=4)
    noise_power = 2 * 2.0 ** 2
    pulses = blanker.dme_pairs(count, peak_power=100 * noise_power, duty=0.03, seed=5, offset_hz=1.3e6)
    hit = clean + pulses
    fe_i, fe_q = siggen.quantize(hit)
    shift = 8
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, THRESHOLD_8), BlankerWrite(0, regs.BLANK_GUARD, guard(20, 20)),
              BlankerWrite(0, regs.BLANK_CTRL, ctrl(1, shift, train=1))]
    _, _, flags, _ = Blanker(exact=False).run(2 * fe_i, 2 * fe_q, np.zeros(count, bool), count + DELAY, writes)
    flags = flags[DELAY:]
    reference = blanker.prompt_snr_db(prompts(clean, np.zeros(count, bool), code))
    blanked = blanker.prompt_snr_db(prompts(hit, flags, code))
    unblanked = blanker.prompt_snr_db(prompts(hit, np.zeros(count, bool), code))
    expected_loss = -10 * math.log10(1 - flags.mean())
    assert abs(blanked - (reference - expected_loss)) < 0.5
    assert unblanked < blanked - 1.0


def test_pooled_snr_of_equal_channels():
    rng = np.random.default_rng(2)
    sets = [10.0 + rng.normal(0, 1, 400) + 1j * rng.normal(0, 1, 400) for _ in range(16)]
    pooled, per_channel, error = blanker.pooled_snr_db(sets)
    assert abs(pooled - 20.0) < 0.3 and len(per_channel) == 16 and 0 < error < 0.1


def test_marks_stop_at_the_first_period_after_reset():
    # k = 0 keeps the training of the enable to periods 0 to 3, so the spike of period 4 crosses
    count, shift = 400, 0
    x_i, x_q, flag = constant(count)
    flag[:2] = True
    x_i[:2] = x_q[:2] = 0
    x_i[4] = x_q[4] = 20
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, setup(0, shift, 10, 0, 2 << shift))
    # the upstream-blanked samples of periods 0 and 1 lie in the window, so they count
    assert list(np.nonzero(y_flag[DELAY:])[0]) == [0, 1, 2, 3, 4] and trace.count[-1] == 5
    assert list(np.nonzero(trace.training)[0]) == [0, 1, 2]


def test_enable_trains_once_and_only_when_it_sets_en():
    count, shift = 3000, 6
    length = 4 << shift
    x_i, x_q, flag = constant(count, 2)
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, THRESHOLD_8),
              BlankerWrite(100, regs.BLANK_CTRL, ctrl(1, shift, train=1)),
              BlankerWrite(1000, regs.BLANK_CTRL, ctrl(1, shift, window=9)),
              BlankerWrite(1500, regs.BLANK_CTRL, ctrl(0, shift)),
              BlankerWrite(2000, regs.BLANK_CTRL, ctrl(1, shift))]
    _, _, _, trace = Blanker().run(x_i, x_q, flag, count, writes)
    # N counts down in the period that loads it, so the flag reads clear in the last one
    expected = list(range(100, 100 + length - 1)) + list(range(2000, 2000 + length - 1))
    assert list(np.nonzero(trace.training)[0]) == expected


def test_disabled_blanker_keeps_written_state_and_counts_empty_windows():
    count = 3000
    x_i, x_q, flag = constant(count)
    writes = [BlankerWrite(0, regs.BLANK_CTRL, ctrl(0, 4, 8)), BlankerWrite(700, regs.BLANK_FLOOR, 12345),
              BlankerWrite(900, regs.BLANK_COUNT, 77), BlankerWrite(1000, regs.BLANK_CTRL, ctrl(0, 4, 9))]
    y_i, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    periods = np.arange(count)
    sequence = np.where(periods < 1000, (periods + 1) // 256, 3 + (periods - 1000 + 1) // 512)
    assert (trace.duty_seq == sequence).all() and (trace.duty == 0).all()
    assert (trace.floor == np.where(periods < 700, 0, 12345)).all()
    assert (trace.count == np.where(periods < 900, 0, 77)).all()
    assert (y_i[DELAY:] == x_i[:-DELAY]).all() and not y_flag[DELAY:].any()


# Recovery from a low estimate

RUN_MAX = defs.BLANK_RUN_MAX


def first_quiet_period(start, floor, power, shift, threshold, skipped=()):
    """Period from which a steady input of `power` stops crossing, when the estimate `floor`
    starts learning in period `start` and one update a period follows, except in `skipped`."""
    t = start
    while power << (shift + defs.BLANK_THRESHOLD_FRAC) > threshold * floor:
        if t not in skipped:
            floor = floor - (floor >> shift) + power
        t += 1
    return t, floor


def test_recovery_after_silent_training_blanks_a_full_excess_count_then_learns():
    # the input is silent through the training of the enable, so the estimate stays 0
    count, shift, power = 2 * RUN_MAX + 1000, 4, 8
    quiet = 4 << shift
    x_i, x_q, flag = constant(count, 2)
    x_i[:quiet] = x_q[:quiet] = 0
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, THRESHOLD_8), BlankerWrite(0, regs.BLANK_CTRL, ctrl(1, shift))]
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    # sample n is presented in period n + 128 and finds the excess count at n, so the
    # estimate first learns from sample quiet + RUN_MAX in period quiet + RUN_MAX + 128
    learn = quiet + RUN_MAX + DELAY
    stop, _ = first_quiet_period(learn, 0, power, shift, THRESHOLD_8)
    assert (trace.floor[:learn] == 0).all() and trace.floor[learn] == power
    assert list(np.nonzero(y_flag[DELAY:])[0]) == list(range(quiet, stop))
    assert trace.count[-1] == stop - quiet
    assert list(trace.excess[quiet + DELAY:learn]) == list(range(1, RUN_MAX + 1))
    # the first clear sample, presented in period stop + 128, takes the count below the limit
    assert (trace.excess[learn:stop + DELAY] == RUN_MAX).all() and trace.excess[stop + DELAY] == RUN_MAX - 1
    assert trace.excess[stop + DELAY + RUN_MAX - 1] == 0 and (trace.excess[stop + DELAY + RUN_MAX - 1:] == 0).all()
    assert power << shift <= trace.floor[-1] <= (power << shift) + power - 1


def test_recovery_after_a_floor_shift_change_without_a_floor_write():
    power, write = 8, 1000
    count = write + 2 * RUN_MAX + 2000
    x_i, x_q, flag = constant(count, 2)
    writes = setup(0, 4, 0, 0, power << 4)
    writes.append(BlankerWrite(write, regs.BLANK_CTRL, ctrl(1, 12)))
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    # the 128 samples in the delay line still learn, which takes the estimate only to about
    # 1,140 of the 4,096 that stop the crossings with k = 12
    floor = power << 4
    for _ in range(DELAY):
        floor = floor - (floor >> 12) + power
    learn = write + DELAY + RUN_MAX
    assert (trace.floor[write + DELAY - 1:learn] == floor).all()
    stop, _ = first_quiet_period(learn, floor, power, 12, THRESHOLD_8)
    assert list(np.nonzero(y_flag[DELAY:])[0]) == list(range(write, stop))
    assert trace.excess.max() == RUN_MAX and trace.excess[-1] == 0


def test_missing_strobes_hold_the_excess_count_and_never_feed_the_estimate():
    count, shift, power = RUN_MAX + 4000, 8, 8
    quiet = 4 << shift
    x_i, x_q, flag = constant(count, 2)
    x_i[:quiet] = x_q[:quiet] = 0
    # unmarked (no guards) missing samples before and after the count fills
    missing = [quiet + n for n in list(range(100, 110)) + list(range(RUN_MAX + 22, RUN_MAX + 27))]
    for n in missing:
        x_i[n] = x_q[n] = 0
        flag[n] = True
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, THRESHOLD_8), BlankerWrite(0, regs.BLANK_CTRL, ctrl(1, shift))]
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    learn = quiet + RUN_MAX + 10 + DELAY
    skipped = {n + DELAY for n in missing}
    stop, _ = first_quiet_period(learn, 0, power, shift, THRESHOLD_8, skipped)
    assert trace.floor[learn - 1] == 0 and trace.floor[learn] == power
    assert (trace.excess[quiet + 100 + DELAY:quiet + 110 + DELAY] == 100).all()
    flagged = np.nonzero(y_flag[DELAY:])[0]
    assert list(flagged) == list(range(quiet, stop))
    assert trace.count[-1] == stop - quiet - len(missing)
    for period in skipped:
        assert trace.floor[period] == trace.floor[period - 1]


def test_missing_strobes_inside_a_guard_window_raise_the_excess_count():
    count, shift = 4000, 8
    quiet = 4 << shift
    x_i, x_q, flag = constant(count, 2)
    x_i[:quiet] = x_q[:quiet] = 0
    flag[quiet + 100:quiet + 110] = True
    x_i[quiet + 100:quiet + 110] = x_q[quiet + 100:quiet + 110] = 0
    # the post-guard of sample quiet + 99 marks the missing samples
    writes = setup(0, shift, 0, 20, 0)
    _, _, _, trace = Blanker().run(x_i, x_q, flag, count, writes)
    assert list(trace.excess[quiet + DELAY:quiet + DELAY + 200]) == list(range(1, 201))


def test_one_pulse_pair_never_fills_the_excess_count():
    # one X-mode pair 20 dB over a steady floor of 32, both guards at their largest
    # the pair comes after the training of the enable, which leaves the written floor as it is
    count, shift = 10000, 10
    sigma = blanker.DME_PULSE_WIDTH / (2 * math.sqrt(2 * math.log(2)))
    t = (np.arange(count) - 1000 - (4 << shift)) / siggen.SAMPLE_RATE
    envelope = np.exp(-0.5 * (t / sigma) ** 2) + np.exp(-0.5 * ((t - blanker.DME_PAIR_SPACING) / sigma) ** 2)
    pair = 4 + math.sqrt(100 * 32) * envelope
    x_i = np.clip(np.round(pair), -32, 31).astype(np.int64)
    x_q = np.full(count, 4, dtype=np.int64)
    writes = setup(0, shift, 127, 255, 32 << shift)
    _, _, y_flag, trace = Blanker().run(x_i, x_q, np.zeros(count, bool), count, writes)
    marked = int(y_flag[DELAY:].sum())
    assert 1000 < marked < 1500 and trace.excess.max() == marked
    assert (trace.floor == 32 << shift).all() and trace.excess[-1] == 0


def test_dme_pairs_at_three_percent_never_fill_the_excess_count():
    rng = np.random.default_rng(12)
    count, shift = 400_000, 10
    noise = rng.normal(0, 4, count) + 1j * rng.normal(0, 4, count)
    pulses = blanker.dme_pairs(count, peak_power=100 * 32, duty=0.03, seed=8, offset_hz=1.3e6)
    total = noise + pulses
    x_i = np.clip(np.round(total.real), -32, 31).astype(np.int64)
    x_q = np.clip(np.round(total.imag), -32, 31).astype(np.int64)
    for pre, post in ((20, 20), (40, 40), (127, 255)):
        writes = setup(0, shift, pre, post, 32 << shift)
        _, _, y_flag, trace = Blanker().run(x_i, x_q, np.zeros(count, bool), count, writes)
        assert 0.03 < y_flag[DELAY:].mean() < 0.25
        assert 500 < trace.excess.max() < RUN_MAX


def noise_step(count, step, low, high, seed):
    rng = np.random.default_rng(seed)
    sigma = np.where(np.arange(count) < step, low, high)
    x_i = np.clip(np.round(rng.normal(0, 1, count) * sigma), -32, 31).astype(np.int64)
    x_q = np.clip(np.round(rng.normal(0, 1, count) * sigma), -32, 31).astype(np.int64)
    return x_i, x_q


def test_recovery_after_a_step_up_in_noise():
    count, shift, step = 60000, 8, 10000
    x_i, x_q = noise_step(count, step, 4.0, 12.0, 3)
    power = x_i * x_i + x_q * x_q
    writes = setup(0, shift, 10, 10, 32 << shift)
    for exact in (True, False):
        _, _, y_flag, trace = Blanker(exact).run(x_i, x_q, np.zeros(count, bool), count, writes)
        presented = y_flag[DELAY:]
        assert presented[step:step + RUN_MAX].all()
        assert trace.excess.max() == RUN_MAX and trace.excess[-1] < RUN_MAX
        assert presented[-20000:].mean() < 0.01
        assert abs(trace.floor[-1] / (1 << shift) / power[step:].mean() - 1) < 0.15


def scalar_blanker(x_i, x_q, flag, count, writes):
    """A literal sample-by-sample reading of the blanker's steps, for random checks."""
    state = dict(ctrl=0, threshold=0, pre=0, post=0, floor=0, count=0, post_left=0, train=0, excess=0)
    marks = [False] * count
    flagged, floors, excesses, counts = [], [], [], []
    for t in range(count):
        for write in writes:
            if write.period != t:
                continue
            if write.offset == regs.BLANK_CTRL:
                rising = write.value & 1 and not state["ctrl"] & 1
                state["ctrl"] = write.value
                if write.value >> regs.BLANK_TRAIN & 1 or rising:
                    state["train"] = 4 << ((write.value >> regs.BLANK_SHIFT_LSB) & 15)
            elif write.offset == regs.BLANK_THRESHOLD:
                state["threshold"] = write.value & 0x3FF
            elif write.offset == regs.BLANK_GUARD:
                state["pre"], state["post"] = write.value & 0x7F, (write.value >> 16) & 0xFF
            elif write.offset == regs.BLANK_FLOOR:
                state["floor"] = write.value & ((1 << 27) - 1)
        enable = state["ctrl"] & 1
        shift = (state["ctrl"] >> 4) & 15
        power = int(x_i[t]) ** 2 + int(x_q[t]) ** 2
        crosses = power * 2 ** (shift + 4) > state["threshold"] * state["floor"]
        if enable and state["train"] == 0 and not flag[t] and crosses:
            for j in range(max(t - state["pre"], 0), t + 1):
                marks[j] = True
            state["post_left"] = state["post"]
        else:
            if state["post_left"]:
                marks[t] = True
            state["post_left"] = max(state["post_left"] - 1, 0)
        j = t - DELAY
        if j >= 0:
            own, upstream = marks[j], bool(flag[j])
            if own:
                state["count"] += 1
            if enable and not upstream and (not own or state["excess"] == RUN_MAX):
                state["floor"] += int(x_i[j]) ** 2 + int(x_q[j]) ** 2 - (state["floor"] >> shift)
            if own:
                state["excess"] = min(state["excess"] + 1, RUN_MAX)
            elif not upstream:
                state["excess"] = max(state["excess"] - 1, 0)
            flagged.append(own or upstream)
        else:
            flagged.append(True)
        if state["train"]:
            state["train"] -= 1
        floors.append(state["floor"])
        excesses.append(state["excess"])
        counts.append(state["count"])
    return np.array(flagged), np.array(floors), np.array(excesses), np.array(counts)


def test_recovery_follows_a_literal_reading_of_the_steps():
    rng = np.random.default_rng(21)
    count = 30000
    x_i, x_q = noise_step(count, 12000, 2.0, 9.0, 4)
    flag = rng.random(count) < 0.01
    flag[5000:5100] = True
    x_i[flag] = x_q[flag] = 0
    writes = [BlankerWrite(0, regs.BLANK_THRESHOLD, 0x060), BlankerWrite(0, regs.BLANK_GUARD, guard(5, 30)),
              BlankerWrite(0, regs.BLANK_CTRL, ctrl(1, 6)),
              BlankerWrite(7000, regs.BLANK_CTRL, ctrl(1, 9)),
              BlankerWrite(9000, regs.BLANK_CTRL, ctrl(0, 9)),
              BlankerWrite(9500, regs.BLANK_CTRL, ctrl(1, 5)),
              BlankerWrite(20000, regs.BLANK_FLOOR, 3),
              BlankerWrite(25000, regs.BLANK_CTRL, ctrl(1, 7, train=1))]
    _, _, y_flag, trace = Blanker().run(x_i, x_q, flag, count, writes)
    flagged, floors, excesses, counts = scalar_blanker(x_i, x_q, flag, count, writes)
    assert trace.excess.max() == RUN_MAX
    assert (y_flag == flagged).all()
    assert (trace.floor == floors).all() and (trace.excess == excesses).all() and (trace.count == counts).all()
