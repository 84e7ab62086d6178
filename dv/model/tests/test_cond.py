"""Conditioning and the sample mapping, against a scalar reading of the rules."""

import math

import numpy as np

from jndmodel import defs
from jndmodel.cond import CondSamples, CondSetting, FeInput, condition, read_fe, write_fe
from jndmodel.lo import COS, SIN


def test_lo_table_is_the_rounded_quarter_offset_cosine():
    for k in range(32):
        angle = 2 * math.pi * (k + 0.5) / 32
        assert COS[k] == round(15 * math.cos(angle))
        assert SIN[k] == round(15 * math.sin(angle))
        assert abs(15 * math.cos(angle) - COS[k]) != 0.5
    assert COS[0] == 15 and SIN[0] == 1 and SIN[8] == 15


def scalar(fe, ctrl, rate):
    acc = [0, 0]
    theta = 0
    shift = (ctrl >> 4) & 15
    out = []
    for index in range(len(fe)):
        if fe.kind[index] == ord("M"):
            out.append((0, 0))
            if ctrl & 2:
                theta = (theta + rate) % (1 << 32)
            continue
        x = (int(fe.i[index]), int(fe.q[index]))
        if ctrl & 1:
            y = [2 * x[r] - (acc[r] >> shift) for r in range(2)]
            acc = [acc[r] + y[r] for r in range(2)]
        else:
            y = [2 * x[0], 2 * x[1]]
        if ctrl & 2:
            k = theta >> 27
            m_i = y[0] * int(COS[k]) + y[1] * int(SIN[k])
            m_q = y[1] * int(COS[k]) - y[0] * int(SIN[k])
            y = [(m_i + 16) >> 5, (m_q + 16) >> 5]
            theta = (theta + rate) % (1 << 32)
        out.append(tuple(y))
    return out


def random_fe(count, seed):
    rng = np.random.default_rng(seed)
    kind = np.where(rng.random(count) < 0.03, ord("M"), ord("N")).astype(np.uint8)
    i = rng.integers(-8, 8, count) + (rng.random(count) < 0.7)
    q = rng.integers(-8, 8, count)
    i = np.clip(i, -8, 7)
    return FeInput(kind, np.where(kind == ord("M"), 0, i), np.where(kind == ord("M"), 0, q))


def test_dc_removal_and_mixer_match_the_scalar_reading():
    fe = random_fe(5000, 1)
    for ctrl, rate in ((0, 0), (1 | (3 << 4), 0), (2, 0x1234_5678), (3 | (9 << 4), -0x0ABC_DEF0 & 0xFFFFFFFF)):
        out_i, out_q, blank = condition(fe, [CondSetting(0, ctrl, rate)])
        expected = scalar(fe, ctrl, rate)
        assert list(zip(out_i.tolist(), out_q.tolist())) == expected
        assert np.array_equal(blank, fe.kind == ord("M"))
        assert np.abs(out_i).max() <= 31 and np.abs(out_q).max() <= 31


def test_dc_removal_converges_to_the_input_mean():
    count = 20000
    fe = FeInput(np.full(count, ord("N"), dtype=np.uint8), np.full(count, 5), np.full(count, -3))
    out_i, out_q, _ = condition(fe, [CondSetting(0, 1 | (4 << 4), 0)])
    assert out_i[-100:].tolist() == [0] * 100 and out_q[-100:].tolist() == [0] * 100


def test_fe_delay_maps_period_m_to_sample_m_plus_delay(tmp_path):
    count = 50
    fe = FeInput(np.full(count, ord("N"), dtype=np.uint8), np.arange(count) % 8, -(np.arange(count) % 7))
    fe.kind[7] = ord("M")
    fe.kind[9] = ord("D")
    path = tmp_path / "fe.txt"
    write_fe(path, fe, (np.full(count, -8), np.full(count, -8)))
    back = read_fe(path)
    assert np.array_equal(back.i, np.where(fe.kind == ord("M"), 0, fe.i))
    delay = defs.FE_DELAY
    samples = CondSamples.from_fe([back] * 4, count + delay)
    assert samples.blank[0, :delay].all()
    assert samples.i[0, delay + 3] == 2 * 3
    assert samples.blank[0, delay + 7] and samples.i[0, delay + 7] == 0
    assert samples.i[0, delay + 9] == 2 * (9 % 8)
