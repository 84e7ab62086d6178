"""Reference code chips and windows, from the interface specification (Code generation, Correlation)."""

from dataclasses import dataclass, field

MCODE_DEPTH = 4096
CODE_LEN_MIN = 2
STAGES_MAX = 25


@dataclass
class Code:
    mem: bool = False
    a_taps: int = 0
    b_taps: int = 0
    a_init: int = 0
    b_init: int = 0
    a_stages: int = 1
    b_stages: int = 1
    a_short: int = 0
    sec_entry: int = 0
    sec_len: int = 0


@dataclass
class SlotCode:
    code_len: int
    pilot: Code
    data: Code
    cfg_extra: int = 0

    def load_words(self):
        """Context words as the engine hands them over at START."""
        cfg = self.cfg_extra & ~(3 << 8)
        cfg |= (1 << 8) if self.pilot.mem else 0
        cfg |= (1 << 9) if self.data.mem else 0
        sec = (self.pilot.sec_entry | (self.pilot.sec_len << 8) | (self.data.sec_entry << 16)
               | (self.data.sec_len << 24))
        a_short = self.pilot.a_short | (self.data.a_short << 16)
        words = [cfg, self.code_len]
        for code in (self.pilot, self.data):
            words += [code.a_taps, code.b_taps, code.a_init, code.b_init,
                      code.a_stages | (code.b_stages << 8)]
        words += [sec, a_short]
        return words


class Register:
    """One LFSR register: s[0] is the current output, s[N-1] takes the feedback."""

    def __init__(self, stages, taps, init):
        if stages == 0 or stages > STAGES_MAX:
            stages = STAGES_MAX
        self.stages = stages
        self.taps = [(taps >> k) & 1 for k in range(stages)]
        self.init = [(init >> k) & 1 for k in range(stages)]
        self.state = list(self.init)

    def reload(self):
        self.state = list(self.init)

    def output(self):
        return self.state[0]

    def step(self):
        feedback = 0
        for tap, bit in zip(self.taps, self.state):
            feedback ^= tap & bit
        self.state = self.state[1:] + [feedback]


def effective_len(code_len):
    return max(code_len, CODE_LEN_MIN)


def lfsr_epoch(code, code_len, count):
    """The first `count` chips of an epoch (count <= CODE_LEN)."""
    reg_a = Register(code.a_stages, code.a_taps, code.a_init)
    reg_b = Register(code.b_stages, code.b_taps, code.b_init)
    since_load = 0
    chips = []
    for _ in range(min(count, code_len)):
        chips.append(reg_a.output() ^ reg_b.output())
        since_load += 1
        if code.a_short and since_load == code.a_short:
            reg_a.reload()
            since_load = 0
        else:
            reg_a.step()
        reg_b.step()
    return chips


def memory_epoch(code, code_len, count, image):
    base = code.a_taps & (MCODE_DEPTH - 1)
    chips = []
    for chip in range(min(count, code_len)):
        word = image[(base + chip // 64) % MCODE_DEPTH]
        chips.append((word >> (chip % 64)) & 1)
    return chips


@dataclass
class Stream:
    """Chip u[j] of the stream since chip 0 is chip j mod CODE_LEN of the epoch."""

    code: Code
    code_len: int
    image: list
    epoch: list = field(default_factory=list)

    def chip(self, index):
        length = effective_len(self.code_len)
        position = index % length
        if position >= len(self.epoch):
            want = min(length, max(position + 1, 2 * len(self.epoch), 4096))
            if self.code.mem:
                self.epoch = memory_epoch(self.code, length, want, self.image)
            else:
                self.epoch = lfsr_epoch(self.code, length, want)
        return self.epoch[position]


def advances(rate, frac, count):
    """Carries of the code NCO: the fraction adds 4*rate every sample."""
    out = []
    for _ in range(count):
        total = frac + 4 * rate
        out.append(total >> 32)
        frac = total & 0xFFFFFFFF
    return out


def sec_chip(sc_image, entry, position):
    value = sc_image[2 * entry] | (sc_image[2 * entry + 1] << 64)
    return (value >> position) & 1


def expected_ops(slot_code, rate, frac, count, mc_image, sc_image):
    """Per operation: prompt chip, epoch flag, windows with valid bits, for
    `count` operations from the first one after a start."""
    length = effective_len(slot_code.code_len)
    streams = [Stream(slot_code.pilot, slot_code.code_len, mc_image),
               Stream(slot_code.data, slot_code.code_len, mc_image)]
    prompt = 0
    result = []
    for advance in advances(rate, frac, count):
        windows = []
        valid = 0
        for tap in range(5):
            if prompt - 2 + tap >= 0:
                valid |= 1 << tap
        for stream in streams:
            window = 0
            for tap in range(5):
                if valid >> tap & 1:
                    window |= stream.chip(prompt - 2 + tap) << tap
            windows.append(window)
        epoch = (prompt + advance) // length > prompt // length
        result.append({
            "chip": prompt % length,
            "epoch": int(epoch),
            "advance": advance,
            "prompt": prompt,
            "win_pilot": windows[0],
            "win_data": windows[1],
            "valid": valid,
        })
        prompt += advance
    return result
