"""Fixed-point reference of the FFT pipelines, written from the arithmetic in
doc/units/acq.rst (FFT pipelines): radix-2 stages in stream order, growth
stages that saturate, halving stages with convergent rounding, twiddles from
the generated eighth-circle table with round-half-up products.

forward() and inverse() take integer rails in the pipeline's input order and
return integer rails in its output order (bit-reversed for the forward one,
natural for the inverse one).
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "rtl", "acq"))

import gen_twiddle  # noqa: E402

ANGLE_BITS = 15
COEF_FRAC = 15
EIGHTH = 1 << (ANGLE_BITS - 3)

_TABLE = np.array([gen_twiddle.entry(i) for i in range(EIGHTH + 1)], dtype=np.int64)


def twiddle(angle):
    """cos and sin of 2*pi*angle/2^15 from the eighth-circle table."""
    angle = np.asarray(angle, dtype=np.int64)
    octant = angle >> (ANGLE_BITS - 3)
    residue = angle & (EIGHTH - 1)
    index = np.where(octant & 1, EIGHTH - residue, residue)
    c = _TABLE[index, 0]
    s = _TABLE[index, 1]
    cos = np.select([octant == 0, octant == 1, octant == 2, octant == 3, octant == 4, octant == 5, octant == 6],
                    [c, s, -s, -c, -c, -s, s], c)
    sin = np.select([octant == 0, octant == 1, octant == 2, octant == 3, octant == 4, octant == 5, octant == 6],
                    [s, c, c, s, -s, -c, -c], -s)
    return cos, sin


def saturate(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def halve(value):
    """value / 2, rounded half to even; 2^width - 1 rounds to 2^(width-1) and
    is saturated by the caller."""
    quotient = value >> 1
    return quotient + ((value & 1) & (quotient & 1))


def butterfly(re, im, delay, rotate, forward, scale, width):
    """One radix-2 stage over the stream: sums first, differences second in
    every block of 2*delay. rotate marks the second-half points turned by -j
    (forward) or +j (inverse) before the butterfly."""
    size = re.size
    blocks_re = re.reshape(-1, 2 * delay)
    blocks_im = im.reshape(-1, 2 * delay)
    a_re, a_im = blocks_re[:, :delay], blocks_im[:, :delay]
    b_re, b_im = blocks_re[:, delay:], blocks_im[:, delay:]
    turn = rotate.reshape(-1, 2 * delay)[:, delay:]
    if forward:
        x_re, x_im = np.where(turn, b_im, b_re), np.where(turn, -b_re, b_im)
    else:
        x_re, x_im = np.where(turn, -b_im, b_re), np.where(turn, b_re, b_im)
    rails = [a_re + x_re, a_im + x_im, a_re - x_re, a_im - x_im]
    rails = [saturate(halve(v) if scale else v, width) for v in rails]
    out_re = np.concatenate([rails[0], rails[2]], axis=1).reshape(size)
    out_im = np.concatenate([rails[1], rails[3]], axis=1).reshape(size)
    return out_re, out_im


def multiply(re, im, angle, forward, width):
    """Twiddle product, exact where the angle is zero."""
    cos, sin = twiddle(angle)
    if forward:
        sin = -sin
    half = 1 << (COEF_FRAC - 1)
    prod_re = saturate((re * cos - im * sin + half) >> COEF_FRAC, width)
    prod_im = saturate((re * sin + im * cos + half) >> COEF_FRAC, width)
    unity = angle == 0
    return np.where(unity, re, prod_re), np.where(unity, im, prod_im)


def forward(x_re, x_im, log2n, in_w, out_w):
    size = 1 << log2n
    grow = out_w - in_w
    re = np.asarray(x_re, dtype=np.int64)
    im = np.asarray(x_im, dtype=np.int64)
    pos = np.arange(size, dtype=np.int64)
    for stage in range(log2n):
        delay = 1 << (log2n - 1 - stage)
        if stage % 2:
            rotate = ((pos >> (log2n - stage)) & 1).astype(bool)
        else:
            rotate = np.zeros(size, dtype=bool)
        re, im = butterfly(re, im, delay, rotate, True, stage >= grow, out_w)
        span = log2n - (stage - 1)
        if stage % 2 and span >= 3:
            n3 = pos & ((1 << (span - 2)) - 1)
            k1 = (pos >> (span - 1)) & 1
            k2 = (pos >> (span - 2)) & 1
            angle = (n3 * (k1 + 2 * k2)) << (ANGLE_BITS - span)
            re, im = multiply(re, im, angle, True, out_w)
    return re, im


def inverse(x_re, x_im, log2n, in_w, out_w):
    size = 1 << log2n
    grow = out_w - in_w
    re = np.asarray(x_re, dtype=np.int64)
    im = np.asarray(x_im, dtype=np.int64)
    pos = np.arange(size, dtype=np.int64)
    for stage in range(log2n):
        if stage % 2 == 0 and stage >= 2:
            block = stage
            b = (pos >> block) & 3
            r = np.array([0, 2, 1, 3], dtype=np.int64)[b]
            exponent = r * (pos & ((1 << block) - 1))
            shift = ANGLE_BITS - block - 2
            angle = exponent << shift if shift >= 0 else exponent >> -shift
            re, im = multiply(re, im, angle, False, out_w)
        delay = 1 << stage
        if stage % 2:
            rotate = ((pos >> (stage - 1)) & 1).astype(bool)
        else:
            rotate = np.zeros(size, dtype=bool)
        re, im = butterfly(re, im, delay, rotate, False, stage >= grow, out_w)
    return re, im


def bit_reverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out
