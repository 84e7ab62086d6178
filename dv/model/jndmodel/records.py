"""Dump records, loop updates and measurement captures as dicts and packed bit vectors."""

from dataclasses import dataclass, asdict

from . import defs


def put(vector, lsb, width, value):
    return vector | ((int(value) & ((1 << width) - 1)) << lsb)


def get(vector, lsb, width):
    return (vector >> lsb) & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class DumpRecord:
    """One dump as it leaves an engine mailbox (fields in DR_* order).

    acc: seven (I, Q) pairs, index 0-4 taps, 5 data prompt, 6 pilot prompt.
    Context fields (gen, lengths, wipe, long, polarity, profile, offsets, cfg, sec) and the effective
    positions are those of the last sample of the completed integration. The rates are those in
    force on the dump sample, after an update applied on it.
    """

    acc: list
    sample: int
    gen: int
    pilot_done: int
    data_done: int
    data_full: int
    first: int
    blank_count: int
    sat: int
    pilot_pos: int
    data_pos: int
    pilot_len: int
    data_len: int
    wipe: int
    long: int
    polarity: int
    profile: int
    carr_rate: int
    code_rate: int
    pilot_off: int
    data_off: int
    warm_ladder: int
    warm: int
    channel: int
    cfg: int
    sec: int

    def to_dict(self):
        return asdict(self)

    def pack(self):
        vector = 0
        for index, (value_i, value_q) in enumerate(self.acc):
            vector = put(vector, defs.DR_ACC_LSB + 2 * defs.ACC_W * index, defs.ACC_W, value_i)
            vector = put(vector, defs.DR_ACC_LSB + 2 * defs.ACC_W * index + defs.ACC_W, defs.ACC_W, value_q)
        vector = put(vector, defs.DR_SAMPLE_LSB, defs.SAMPLE_COUNT_W, self.sample)
        vector = put(vector, defs.DR_GEN_LSB, defs.GEN_W, self.gen)
        vector = put(vector, defs.DR_PILOT_DONE, 1, self.pilot_done)
        vector = put(vector, defs.DR_DATA_DONE, 1, self.data_done)
        vector = put(vector, defs.DR_DATA_FULL, 1, self.data_full)
        vector = put(vector, defs.DR_FIRST, 1, self.first)
        vector = put(vector, defs.DR_BLANK_LSB, defs.BLANK_COUNT_W, self.blank_count)
        vector = put(vector, defs.DR_SAT_LSB, defs.NUM_ACC, self.sat)
        vector = put(vector, defs.DR_PILOT_POS_LSB, defs.SEC_POS_W, self.pilot_pos)
        vector = put(vector, defs.DR_DATA_POS_LSB, defs.SEC_POS_W, self.data_pos)
        vector = put(vector, defs.DR_PILOT_LEN_LSB, defs.INT_LEN_W, self.pilot_len)
        vector = put(vector, defs.DR_DATA_LEN_LSB, defs.INT_LEN_W, self.data_len)
        vector = put(vector, defs.DR_WIPE, 1, self.wipe)
        vector = put(vector, defs.DR_LONG, 1, self.long)
        vector = put(vector, defs.DR_POLARITY, 1, self.polarity)
        vector = put(vector, defs.DR_PROFILE_LSB, defs.PROFILE_W, self.profile)
        vector = put(vector, defs.DR_CARR_RATE_LSB, defs.CARR_RATE_W, self.carr_rate)
        vector = put(vector, defs.DR_CODE_RATE_LSB, defs.CODE_RATE_W, self.code_rate)
        vector = put(vector, defs.DR_PILOT_OFF_LSB, defs.SEC_POS_W, self.pilot_off)
        vector = put(vector, defs.DR_DATA_OFF_LSB, defs.SEC_POS_W, self.data_off)
        vector = put(vector, defs.DR_WARM_LADDER_LSB, defs.LADDER_W, self.warm_ladder)
        vector = put(vector, defs.DR_WARM, 1, self.warm)
        vector = put(vector, defs.DR_CHANNEL_LSB, defs.CHANNEL_W, self.channel)
        vector = put(vector, defs.DR_CFG_LSB, 32, self.cfg)
        vector = put(vector, defs.DR_SEC_LSB, 32, self.sec)
        return vector

    def hex(self):
        return format(self.pack(), "0%dx" % ((defs.DR_W + 3) // 4))

    @classmethod
    def unpack(cls, vector):
        acc = []
        for index in range(defs.NUM_ACC):
            lsb = defs.DR_ACC_LSB + 2 * defs.ACC_W * index
            acc.append((to_signed(get(vector, lsb, defs.ACC_W), defs.ACC_W),
                        to_signed(get(vector, lsb + defs.ACC_W, defs.ACC_W), defs.ACC_W)))
        return cls(
            acc=acc,
            sample=get(vector, defs.DR_SAMPLE_LSB, defs.SAMPLE_COUNT_W),
            gen=get(vector, defs.DR_GEN_LSB, defs.GEN_W),
            pilot_done=get(vector, defs.DR_PILOT_DONE, 1),
            data_done=get(vector, defs.DR_DATA_DONE, 1),
            data_full=get(vector, defs.DR_DATA_FULL, 1),
            first=get(vector, defs.DR_FIRST, 1),
            blank_count=get(vector, defs.DR_BLANK_LSB, defs.BLANK_COUNT_W),
            sat=get(vector, defs.DR_SAT_LSB, defs.NUM_ACC),
            pilot_pos=get(vector, defs.DR_PILOT_POS_LSB, defs.SEC_POS_W),
            data_pos=get(vector, defs.DR_DATA_POS_LSB, defs.SEC_POS_W),
            pilot_len=get(vector, defs.DR_PILOT_LEN_LSB, defs.INT_LEN_W),
            data_len=get(vector, defs.DR_DATA_LEN_LSB, defs.INT_LEN_W),
            wipe=get(vector, defs.DR_WIPE, 1),
            long=get(vector, defs.DR_LONG, 1),
            polarity=get(vector, defs.DR_POLARITY, 1),
            profile=get(vector, defs.DR_PROFILE_LSB, defs.PROFILE_W),
            carr_rate=to_signed(get(vector, defs.DR_CARR_RATE_LSB, defs.CARR_RATE_W), defs.CARR_RATE_W),
            code_rate=get(vector, defs.DR_CODE_RATE_LSB, defs.CODE_RATE_W),
            pilot_off=get(vector, defs.DR_PILOT_OFF_LSB, defs.SEC_POS_W),
            data_off=get(vector, defs.DR_DATA_OFF_LSB, defs.SEC_POS_W),
            warm_ladder=get(vector, defs.DR_WARM_LADDER_LSB, defs.LADDER_W),
            warm=get(vector, defs.DR_WARM, 1),
            channel=get(vector, defs.DR_CHANNEL_LSB, defs.CHANNEL_W),
            cfg=get(vector, defs.DR_CFG_LSB, 32),
            sec=get(vector, defs.DR_SEC_LSB, 32),
        )


@dataclass
class Update:
    """A loop update (UP_* fields). stage_valid says whether the stage fields are carried."""

    channel: int
    gen: int
    carr_rate: int
    code_rate: int
    status: int = 0
    stage_valid: int = 0
    pilot_off: int = 0
    data_off: int = 0
    polarity: int = 0
    wipe: int = 0
    long: int = 0

    def pack(self):
        vector = put(0, defs.UP_CHANNEL_LSB, defs.CHANNEL_W, self.channel)
        vector = put(vector, defs.UP_GEN_LSB, defs.GEN_W, self.gen)
        vector = put(vector, defs.UP_CARR_RATE_LSB, defs.CARR_RATE_W, self.carr_rate)
        vector = put(vector, defs.UP_CODE_RATE_LSB, defs.CODE_RATE_W, self.code_rate)
        vector = put(vector, defs.UP_STATUS_LSB, defs.STATUS_W, self.status)
        vector = put(vector, defs.UP_STAGE_VALID, 1, self.stage_valid)
        vector = put(vector, defs.UP_PILOT_OFF_LSB, defs.SEC_POS_W, self.pilot_off)
        vector = put(vector, defs.UP_DATA_OFF_LSB, defs.SEC_POS_W, self.data_off)
        vector = put(vector, defs.UP_POLARITY, 1, self.polarity)
        vector = put(vector, defs.UP_WIPE, 1, self.wipe)
        vector = put(vector, defs.UP_LONG, 1, self.long)
        return vector

    @classmethod
    def unpack(cls, vector):
        return cls(
            channel=get(vector, defs.UP_CHANNEL_LSB, defs.CHANNEL_W),
            gen=get(vector, defs.UP_GEN_LSB, defs.GEN_W),
            carr_rate=to_signed(get(vector, defs.UP_CARR_RATE_LSB, defs.CARR_RATE_W), defs.CARR_RATE_W),
            code_rate=get(vector, defs.UP_CODE_RATE_LSB, defs.CODE_RATE_W),
            status=get(vector, defs.UP_STATUS_LSB, defs.STATUS_W),
            stage_valid=get(vector, defs.UP_STAGE_VALID, 1),
            pilot_off=get(vector, defs.UP_PILOT_OFF_LSB, defs.SEC_POS_W),
            data_off=get(vector, defs.UP_DATA_OFF_LSB, defs.SEC_POS_W),
            polarity=get(vector, defs.UP_POLARITY, 1),
            wipe=get(vector, defs.UP_WIPE, 1),
            long=get(vector, defs.UP_LONG, 1),
        )


@dataclass
class Capture:
    """A measurement capture of one channel on an epoch sample."""

    channel: int
    sample: int
    frac: int = 0
    chip: int = 0
    pilot_pos: int = 0
    phase: int = 0
    gen: int = 0
    state: int = 0
    cycles: int = 0
    code_rate: int = 0
    carr_rate: int = 0
    status: int = 0

    def to_dict(self):
        return asdict(self)

    def pack(self):
        vector = put(0, defs.MC_FRAC_LSB, defs.CODE_FRAC_W, self.frac)
        vector = put(vector, defs.MC_CHIP_LSB, defs.CHIP_W, self.chip)
        vector = put(vector, defs.MC_POS_LSB, defs.SEC_POS_W, self.pilot_pos)
        vector = put(vector, defs.MC_PHASE_LSB, defs.CARR_PHASE_W, self.phase)
        vector = put(vector, defs.MC_GEN_LSB, defs.GEN_W, self.gen)
        vector = put(vector, defs.MC_STATE_LSB, defs.CH_STATE_W, self.state)
        vector = put(vector, defs.MC_CYCLES_LSB, defs.CARR_CYCLES_W, self.cycles)
        vector = put(vector, defs.MC_CODE_RATE_LSB, defs.CODE_RATE_W, self.code_rate)
        vector = put(vector, defs.MC_CARR_RATE_LSB, defs.CARR_RATE_W, self.carr_rate)
        vector = put(vector, defs.MC_STATUS_LSB, defs.STATUS_W, self.status)
        return vector

    def meas_words(self):
        """The four 64-bit words of this channel's measurement record."""
        mask48 = (1 << 48) - 1
        word0 = (self.frac & 0xFFFFFFFF) | ((self.chip & ((1 << 25) - 1)) << 32) | ((self.pilot_pos & 0x7F) << 57)
        word1 = (self.phase & mask48) | ((self.gen & 0xFF) << 48) | ((self.channel & 0x3F) << 56) | ((self.state & 3) << 62)
        word2 = (self.cycles & 0xFFFFFFFF) | ((self.code_rate & 0xFFFFFFFF) << 32)
        word3 = (self.carr_rate & mask48) | ((self.status & 0xFFFF) << 48)
        return [word0, word1, word2, word3]
