"""Channel context words (shadow layout of the channel window) and their fields."""

from dataclasses import dataclass

from . import defs
from .codes import CodeDef

CODE_DEF_CFG_MASK = (1 << defs.CFG_DATA_EN) | (1 << defs.CFG_PILOT_MEM) | (1 << defs.CFG_DATA_MEM)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def int_len(raw):
    """Integration length field: 0 reads as 1, values over 20 as 20."""
    return min(max(raw, 1), defs.INT_LEN_MAX)


@dataclass
class Context:
    """The 24 shadow words of a channel (words 0 to 23), with field accessors."""

    words: list

    def __post_init__(self):
        words = [int(w) & 0xFFFFFFFF for w in self.words]
        self.words = (words + [0] * defs.CTX_WORDS)[:defs.CTX_RESTART_LAST + 1]

    def copy(self):
        return Context(list(self.words))

    @property
    def cfg(self):
        return self.words[defs.CTX_CFG]

    @property
    def sec(self):
        return self.words[defs.CTX_SEC]

    def code(self, pilot):
        """CodeDef of the pilot (pilot=True) or data code."""
        base = defs.CTX_PILOT_A_TAPS if pilot else defs.CTX_DATA_A_TAPS
        gen = self.words[base + 4]
        short = self.words[defs.CTX_A_SHORT]
        sec = self.sec
        return CodeDef(
            code_len=self.words[defs.CTX_CODE_LEN] & ((1 << defs.CHIP_W) - 1),
            a_taps=self.words[base] & ((1 << defs.LFSR_W) - 1),
            b_taps=self.words[base + 1] & ((1 << defs.LFSR_W) - 1),
            a_init=self.words[base + 2] & ((1 << defs.LFSR_W) - 1),
            b_init=self.words[base + 3] & ((1 << defs.LFSR_W) - 1),
            a_stages=field(gen, defs.GEN_A_STAGES_LSB, defs.LFSR_STAGES_W),
            b_stages=field(gen, defs.GEN_B_STAGES_LSB, defs.LFSR_STAGES_W),
            a_short=field(short, 0 if pilot else 16, defs.A_SHORT_W),
            memory=bool((self.cfg >> (defs.CFG_PILOT_MEM if pilot else defs.CFG_DATA_MEM)) & 1),
            boc=bool((self.cfg >> (defs.CFG_PILOT_BOC if pilot else defs.CFG_DATA_BOC)) & 1),
            sec_entry=field(sec, defs.SEC_PILOT_IDX_LSB if pilot else defs.SEC_DATA_IDX_LSB, defs.SEC_IDX_W),
            sec_len=field(sec, defs.SEC_PILOT_LEN_LSB if pilot else defs.SEC_DATA_LEN_LSB, defs.SEC_LEN_W),
        )

    @property
    def input(self):
        return defs.cfg_input(self.cfg)

    @property
    def profile(self):
        return field(self.cfg, defs.CFG_PROFILE_LSB, defs.PROFILE_W)

    @property
    def pilot_len(self):
        return int_len(field(self.cfg, defs.CFG_PILOT_LEN_LSB, defs.INT_LEN_W))

    @property
    def data_len(self):
        return int_len(field(self.cfg, defs.CFG_DATA_LEN_LSB, defs.INT_LEN_W))

    @property
    def tap_offsets(self):
        lo = self.words[defs.CTX_TAPS_LO]
        hi = self.words[defs.CTX_TAPS_HI]
        raw = [(lo >> (8 * t)) & 0xFF for t in range(4)] + [hi & 0xFF]
        return [signed(value, defs.TAP_OFF_W) for value in raw]

    @property
    def carr_rate(self):
        """Signed 48-bit carrier rate."""
        value = self.words[defs.CTX_CARR_RATE_LO] | ((self.words[defs.CTX_CARR_RATE_HI] & 0xFFFF) << 32)
        return signed(value, defs.CARR_RATE_W)

    @property
    def code_rate(self):
        return self.words[defs.CTX_CODE_RATE]

    @property
    def start_frac(self):
        return self.words[defs.CTX_START_FRAC]

    @property
    def start_phase(self):
        return self.words[defs.CTX_START_PHASE] << 16

    @property
    def start_sample(self):
        return self.words[defs.CTX_START_SAMPLE_LO] | (self.words[defs.CTX_START_SAMPLE_HI] << 32)

    @property
    def warm(self):
        """Warm-start fields as a dict (meaningful with warm_en)."""
        word = self.words[defs.CTX_WARM]
        return dict(
            ladder=field(word, defs.WARM_LADDER_LSB, defs.LADDER_W),
            warm_en=(word >> defs.WARM_EN) & 1,
            pilot_off=field(word, defs.WARM_PILOT_OFF_LSB, defs.SEC_POS_W),
            data_off=field(word, defs.WARM_DATA_OFF_LSB, defs.SEC_POS_W),
            polarity=(word >> defs.WARM_POLARITY) & 1,
            wipe=(word >> defs.WARM_WIPE) & 1,
            long=(word >> defs.WARM_LONG) & 1,
        )

    def committable_from(self, shadow):
        """This context with the committable part (CFG less the code-definition bits, tap offsets) of `shadow`."""
        new = self.copy()
        new.words[defs.CTX_CFG] = (self.cfg & CODE_DEF_CFG_MASK) | (shadow.cfg & ~CODE_DEF_CFG_MASK & 0xFFFFFFFF)
        new.words[defs.CTX_TAPS_LO] = shadow.words[defs.CTX_TAPS_LO]
        new.words[defs.CTX_TAPS_HI] = shadow.words[defs.CTX_TAPS_HI]
        return new


def make_words(pilot, data=None, code_len=None, cfg=0, taps=(-32, -16, 0, 16, 32), carr_rate=0, code_rate=0,
               start_frac=0, start_phase=0, start_sample=0, warm=0):
    """Build the 24 shadow words from CodeDefs and fields (helper for benches and cases).

    cfg: CFG bits other than the memory-code and BOC bits, which come from the CodeDefs.
    """
    data = data or pilot
    code_len = code_len or pilot.code_len
    words = [0] * (defs.CTX_RESTART_LAST + 1)
    from_codes = (1 << defs.CFG_PILOT_MEM) | (1 << defs.CFG_DATA_MEM) | (1 << defs.CFG_PILOT_BOC) | (1 << defs.CFG_DATA_BOC)
    cfg = cfg & ~from_codes
    cfg |= (1 << defs.CFG_PILOT_MEM) if pilot.memory else 0
    cfg |= (1 << defs.CFG_DATA_MEM) if data.memory else 0
    cfg |= (1 << defs.CFG_PILOT_BOC) if pilot.boc else 0
    cfg |= (1 << defs.CFG_DATA_BOC) if data.boc else 0
    words[defs.CTX_CFG] = cfg
    words[defs.CTX_CODE_LEN] = code_len
    for base, code in ((defs.CTX_PILOT_A_TAPS, pilot), (defs.CTX_DATA_A_TAPS, data)):
        words[base] = code.a_taps
        words[base + 1] = code.b_taps
        words[base + 2] = code.a_init
        words[base + 3] = code.b_init
        words[base + 4] = (code.a_stages << defs.GEN_A_STAGES_LSB) | (code.b_stages << defs.GEN_B_STAGES_LSB)
    words[defs.CTX_SEC] = ((pilot.sec_entry << defs.SEC_PILOT_IDX_LSB) | ((pilot.sec_len & 0xFF) << defs.SEC_PILOT_LEN_LSB)
                           | (data.sec_entry << defs.SEC_DATA_IDX_LSB) | ((data.sec_len & 0xFF) << defs.SEC_DATA_LEN_LSB))
    offsets = [t & 0xFF for t in taps]
    words[defs.CTX_TAPS_LO] = offsets[0] | (offsets[1] << 8) | (offsets[2] << 16) | (offsets[3] << 24)
    words[defs.CTX_TAPS_HI] = offsets[4]
    words[defs.CTX_A_SHORT] = (pilot.a_short & 0x1FFF) | ((data.a_short & 0x1FFF) << 16)
    rate = carr_rate & ((1 << 48) - 1)
    words[defs.CTX_CARR_RATE_LO] = rate & 0xFFFFFFFF
    words[defs.CTX_CARR_RATE_HI] = rate >> 32
    words[defs.CTX_CODE_RATE] = code_rate & 0xFFFFFFFF
    words[defs.CTX_START_FRAC] = start_frac & 0xFFFFFFFF
    words[defs.CTX_START_PHASE] = start_phase & 0xFFFFFFFF
    words[defs.CTX_START_SAMPLE_LO] = start_sample & 0xFFFFFFFF
    words[defs.CTX_START_SAMPLE_HI] = (start_sample >> 32) & 0xFFFFFFFF
    words[defs.CTX_WARM] = warm
    return words


def warm_word(ladder=0, pilot_off=0, data_off=0, polarity=0, wipe=0, long=0, enable=True):
    return ((ladder << defs.WARM_LADDER_LSB) | (int(enable) << defs.WARM_EN) | (pilot_off << defs.WARM_PILOT_OFF_LSB)
            | (data_off << defs.WARM_DATA_OFF_LSB) | (polarity << defs.WARM_POLARITY) | (wipe << defs.WARM_WIPE)
            | (long << defs.WARM_LONG))
