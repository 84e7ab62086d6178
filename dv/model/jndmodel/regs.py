"""Register offsets, read from rtl/include/jnd_regs.vh, and address helpers."""

import os

from . import defs

REGS_PATH = os.path.join(os.path.dirname(defs.DEFS_PATH), "jnd_regs.vh")
R = defs.load(REGS_PATH)
globals().update(R)


def cond(k, offset):
    return COND_BASE + COND_STRIDE * k + offset


def queue(q, offset):
    return Q_BASE + Q_STRIDE * q + offset


def channel_word(ch, word):
    return CH_BASE + CH_STRIDE * ch + 4 * word


def profile_word(profile, word):
    return PROF_BASE + PROF_STRIDE * profile + 4 * word


def command(ch, op):
    return (ch << CMD_CH_LSB) | (op << CMD_OP_LSB)


# Double-delta fallback
REG_DD_FALLBACK_COUNT = 0x004C
REG_DD_FALLBACK_CHANNEL = 0x0050
INT_DD_FALLBACK = 22
INT_BITS = max(INT_BITS, INT_DD_FALLBACK + 1)
INT_MASK |= 1 << INT_DD_FALLBACK
INT_EVENT_MASK |= 1 << INT_DD_FALLBACK
