"""Local-oscillator tables shared by the conditioning mixer and the wipe-off."""

import math

import numpy as np

LO_PHASES = 32
LO_AMPLITUDE = 15


def _table(function):
    return np.array(
        [int(round(LO_AMPLITUDE * function(2 * math.pi * (k + 0.5) / LO_PHASES))) for k in range(LO_PHASES)],
        dtype=np.int64,
    )


COS = _table(math.cos)
SIN = _table(math.sin)


def rotate(i, q, index):
    """Rotate (i, q) by minus the table phase at index: (i*C + q*S, q*C - i*S)."""
    c = COS[index]
    s = SIN[index]
    return i * c + q * s, q * c - i * s
