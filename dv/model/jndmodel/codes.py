"""Primary and secondary code chips, as the code generator must produce them."""

from dataclasses import dataclass, field

import numpy as np

from . import defs

MASK25 = (1 << defs.LFSR_W) - 1


def lfsr_bits(taps, init, stages, count):
    """First `count` output bits of one register (s[0] is the output, s[N-1] takes the feedback).

    A stage count of 0 or over 25 acts as 25.
    """
    out = np.zeros(count, dtype=np.uint8)
    if stages == 0 or stages > defs.LFSR_W:
        stages = defs.LFSR_W
    if count == 0:
        return out
    mask = (1 << stages) - 1
    taps &= mask
    state = init & mask
    top = stages - 1
    for index in range(count):
        out[index] = state & 1
        feedback = (state & taps).bit_count() & 1
        state = (state >> 1) | (feedback << top)
    return out


@dataclass(frozen=True)
class CodeDef:
    """One primary code of a channel (pilot or data).

    memory: True for a memory code, whose BASE word is a_taps[9:0].
    boc: BOC(1,1) subcarrier on this code.
    sec_entry, sec_len: secondary-code table entry and length (0 and values over 128 read as 128).
    """

    code_len: int
    a_taps: int = 0
    b_taps: int = 0
    a_init: int = 0
    b_init: int = 0
    a_stages: int = 0
    b_stages: int = 0
    a_short: int = 0
    memory: bool = False
    boc: bool = False
    sec_entry: int = 0
    sec_len: int = 1

    @property
    def sec_length(self):
        return self.sec_len if 0 < self.sec_len <= defs.SEC_CHIPS_MAX else defs.SEC_CHIPS_MAX


def lfsr_code(code):
    """One epoch of an LFSR code: register A restarts every A_SHORT chips, both restart at CODE_LEN."""
    length = code.code_len
    if code.a_short:
        period = min(code.a_short, length)
        reg_a = np.resize(lfsr_bits(code.a_taps, code.a_init, code.a_stages, period), length)
    else:
        reg_a = lfsr_bits(code.a_taps, code.a_init, code.a_stages, length)
    reg_b = lfsr_bits(code.b_taps, code.b_init, code.b_stages, length)
    return reg_a ^ reg_b


def memory_code(code, mcode_ram):
    """One epoch of a memory code from the 4,096-word RAM (a list or array of 64-bit ints)."""
    base = code.a_taps & (defs.MCODE_DEPTH - 1)
    chips = np.arange(code.code_len, dtype=np.int64)
    words = (base + chips // 64) % defs.MCODE_DEPTH
    values = np.array([int(mcode_ram[w]) for w in range(defs.MCODE_DEPTH)], dtype=object)
    picked = values[words]
    bits = (chips % 64).tolist()
    return np.array([(int(word) >> bit) & 1 for word, bit in zip(picked, bits)], dtype=np.uint8)


def secondary_code(code, scode_ram):
    """The SEC_LEN chips of a secondary code: chip j is bit j of {word 2e+1, word 2e}."""
    entry = code.sec_entry % defs.SEC_ENTRIES
    value = int(scode_ram[2 * entry]) | (int(scode_ram[2 * entry + 1]) << 64)
    return np.array([(value >> j) & 1 for j in range(code.sec_length)], dtype=np.uint8)


@dataclass
class CodeMemory:
    """Contents of the memory-code RAM (4,096 x 64) and secondary-code RAM (128 x 64)."""

    mcode: list = field(default_factory=lambda: [0] * defs.MCODE_DEPTH)
    scode: list = field(default_factory=lambda: [0] * defs.SCODE_DEPTH)

    def copy(self):
        return CodeMemory(list(self.mcode), list(self.scode))

    def set_secondary(self, entry, chips):
        """Store a chip sequence (iterable of 0/1, up to 128) as table entry `entry`."""
        value = 0
        for j, chip in enumerate(chips):
            value |= (int(chip) & 1) << j
        self.scode[2 * entry] = value & ((1 << 64) - 1)
        self.scode[2 * entry + 1] = value >> 64

    def set_memory_code(self, base, chips):
        """Store a chip sequence as consecutive 64-chip words from word `base`."""
        chips = list(chips)
        for start in range(0, len(chips), 64):
            value = 0
            for j, chip in enumerate(chips[start:start + 64]):
                value |= (int(chip) & 1) << j
            self.mcode[(base + start // 64) % defs.MCODE_DEPTH] = value


class CodeCache:
    """Memoized epoch chips per code definition and RAM contents."""

    def __init__(self):
        self._primary = {}

    def primary(self, code, memory):
        if code.memory:
            key = (code, tuple(memory.mcode))
        else:
            key = (code,)
        if key not in self._primary:
            self._primary[key] = memory_code(code, memory.mcode) if code.memory else lfsr_code(code)
        return self._primary[key]


# E5b and E5a pairs of the Galileo GIOVE-A E5 codes paper (section "Deriving code generators",
# tables of the E5b and E5a code generators); the initial states and secondary chips are ours.
E5B_POLY_1 = (14, (13, 11, 4, 0))
E5B_POLY_2 = (14, (12, 9, 8, 5, 2, 0))
E5A_POLY_1 = (14, (8, 6, 1, 0))
E5A_POLY_2 = (14, (12, 8, 7, 5, 4, 0))

# GPS L5 structure: 13-stage XA restarted every 8,190 chips, 13-stage XB, 10,230 chips
L5_POLY_A = (13, (12, 10, 9, 0))
L5_POLY_B = (13, (12, 8, 7, 6, 4, 3, 1, 0))
L5_A_SHORT = 8190
NH10 = [0, 0, 0, 0, 1, 1, 0, 1, 0, 1]
NH20 = [0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0]


def taps_of(poly):
    """TAPS word of a polynomial given as (degree, exponents below the degree)."""
    degree, exponents = poly
    value = 0
    for exponent in exponents:
        value |= 1 << exponent
    return degree, value


def e5b_like(init_a, init_b, code_len=10230, **extra):
    """An E5b-style truncated Gold code with our own initial states."""
    stages_a, taps_a = taps_of(E5B_POLY_1)
    stages_b, taps_b = taps_of(E5B_POLY_2)
    return CodeDef(code_len=code_len, a_taps=taps_a, b_taps=taps_b, a_init=init_a, b_init=init_b,
                   a_stages=stages_a, b_stages=stages_b, **extra)


def e5a_like(init_a, init_b, code_len=10230, **extra):
    """An E5a-style truncated Gold code with our own initial states."""
    stages_a, taps_a = taps_of(E5A_POLY_1)
    stages_b, taps_b = taps_of(E5A_POLY_2)
    return CodeDef(code_len=code_len, a_taps=taps_a, b_taps=taps_b, a_init=init_a, b_init=init_b,
                   a_stages=stages_a, b_stages=stages_b, **extra)


def l5_like(init_b, init_a=0x1FFF, code_len=10230, a_short=L5_A_SHORT, **extra):
    """An L5-style code: register A restarts every 8,190 chips, register B runs on."""
    stages_a, taps_a = taps_of(L5_POLY_A)
    stages_b, taps_b = taps_of(L5_POLY_B)
    return CodeDef(code_len=code_len, a_taps=taps_a, b_taps=taps_b, a_init=init_a, b_init=init_b,
                   a_stages=stages_a, b_stages=stages_b, a_short=a_short, **extra)


class TimedMemory:
    """Code RAM contents over time, from host writes (sample m, 'M' or 'S', word, value)."""

    def __init__(self, writes=(), initial=None):
        self.writes = list(writes)
        self.initial = initial or CodeMemory()

    def at(self, sample):
        """Contents after every write answered before `sample`."""
        memory = self.initial.copy()
        for m, kind, word, value in self.writes:
            if m >= sample:
                break
            (memory.mcode if kind == "M" else memory.scode)[word] = value
        return memory
