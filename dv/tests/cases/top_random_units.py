"""Random host programming of the unit windows 0x0600 to 0x0BFF on a fixed seed, with their register file kept here.

The register map of the specification decides every answer: read-write registers read back their
named fields, state registers (floor, count, notch frequencies) and read-only status go to the model,
partial writes, writes to read-only registers and accesses to unlisted offsets answer SLVERR and
change nothing. Two open-loop channels correlate behind the blankers and notches that the random
writes set up, so every dump is compared with the model, and one bounded acquisition request runs
in the middle of the traffic. Random MON_AID writes name only idle channels, so the monitor never
runs on settings that break its rules. Random pushes are not made, because a random request can
take millions of cycles; the one request is pushed with a bounded size.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from tbcase import Satellite, plain_secondary  # noqa: E402

SAMPLES = 12000
CODE_LEN = 255
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
ACTIVE = {0: 0, 9: 1}
ACCESSES = 320

# Read-write registers by offset in their window, with the fields that read back
BLANKER_RW = {0x00: 0x0000_1FF1, 0x04: 0x0000_03FF, 0x08: 0x00FF_007F}
BLANKER_STATE = (0x0C, 0x10)
BLANKER_RO = (0x14, 0x18, 0x1C)
NOTCH_RW = {0x00: 0x0000_1FF1, 0x08: 0x0000_1FF1}
NOTCH_STATE = (0x04, 0x0C)
ACQ_RW = {0x00: 0x033F_0F77, 0x04: 0xFFFF_FFFF, 0x08: 0x01FF_FFFF, 0x0C: 0x01FF_FFFF, 0x10: 0x01FF_FFFF,
          0x14: 0x01FF_FFFF, 0x18: 0x01FF_FFFF, 0x1C: 0x1FFF_1F1F, 0x20: 0xFFFF_FFFF, 0x24: 0xFFFF_FFFF,
          0x28: 0xFFFF_FFFF, 0x2C: 0xFFFF_FFFF, 0x30: 0x00FF_00FF, 0x34: 0x3FFF_FFFF, 0x38: 0x0000_313F,
          0x3C: 0xFFFF_FFFF, 0x40: 0xFFFF_FFFF, 0x44: 0xFFFF_FFFF, 0x48: 0xFFFF_FFFF, 0x4C: 0x0000_FFFF,
          0x50: 0xFFFF_FFFF, 0x54: 0xFFFF_FFFF, 0x58: 0xFFFF_FFFF, 0x5C: 0xFFFF_FFFF}
ACQ_TPL_ADDR, ACQ_TPL_DATA = 0x68, 0x6C
ACQ_WRITE_ONLY = (0x60, 0x64)
ACQ_RO = (0x70, 0x74, 0x78, 0x7C, 0x80, 0x84)
MON_RW = {0x00: 0x0000_1F07, 0x04: 0x0000_173F, 0x08: 0x0000_FFFF, 0x0C: 0x0000_FFFF, 0x10: 0xFFFF_FFFF,
          0x14: 0xFFFF_FFFF, 0x18: 0xFFFF_FFFF, 0x1C: 0x000F_013F, 0x20: 0x001F_FFFF, 0x24: 0x001F_FFFF,
          0x28: 0x001F_FFFF, 0x2C: 0x0000_000F, 0x30: 0x0000_FFFF, 0x34: 0x0000_FFFF, 0x38: 0xFFFF_FFFF,
          0x3C: 0x0000_001F}
MON_RO = (0x80, 0x84, 0x88, 0x8C, 0x90)
MON_AID = 0x04


class Registers:
    """The unit windows' register file as the specification defines it."""

    def __init__(self, case, inputs=range(4), slices_only=False):
        reg = case.reg
        self.rw = {}
        self.state = []
        self.read_only = []
        self.unmapped = []
        self.values = {}
        self.template = {}
        self.template_addr = 0
        for k in inputs:
            blanker = reg.BLANKER_WINDOW + 0x20 * k
            notch = reg.NOTCH_WINDOW + 0x20 * k
            self.rw.update({blanker + o: m for o, m in BLANKER_RW.items()})
            self.rw.update({notch + o: m for o, m in NOTCH_RW.items()})
            self.state += [blanker + o for o in BLANKER_STATE] + [notch + o for o in NOTCH_STATE]
            self.read_only += [blanker + o for o in BLANKER_RO]
            self.unmapped += [notch + o for o in (0x10, 0x14, 0x18, 0x1C)]
        if slices_only:
            return
        self.rw.update({reg.ACQ_WINDOW + o: m for o, m in ACQ_RW.items()})
        self.rw.update({reg.CODELESS_WINDOW + o: m for o, m in MON_RW.items()})
        self.read_only += [reg.ACQ_WINDOW + o for o in ACQ_RO] + [reg.CODELESS_WINDOW + o for o in MON_RO]
        self.unmapped += [reg.BLANKER_WINDOW + o for o in (0xC0, 0xE4, 0xFC)]
        self.unmapped += [reg.NOTCH_WINDOW + o for o in (0xC0, 0xC8, 0xFC)]
        self.unmapped += [reg.ACQ_WINDOW + o for o in (0x88, 0x8C, 0xB0, 0xFC)]
        self.unmapped += [reg.CODELESS_WINDOW + o for o in (0x40, 0x7C, 0x94, 0xFC)]
        self.unmapped += [0x0A00, 0x0A40, 0x0B04, 0x0BFC]


def random_write(case, regs_file, addr, rng, idle):
    """A random write to a read-write register, full or partial, with the register file kept up to date."""
    data = int(rng.integers(0, 1 << 32))
    if addr == case.reg.CODELESS_WINDOW + MON_AID:
        data = (data & ~0x3F) | int(idle[rng.integers(len(idle))])
    if rng.random() < 0.15:
        # a partial write to a unit window is refused before any unit sees it
        case.we(addr, data, int(rng.integers(1, 15)))
        return
    if addr == case.reg.CODELESS_WINDOW + MON_AID and data >> 12 & 1 and (data >> 8 & 7) >= case.num_inputs:
        # an own input that the build does not have is refused, and the register keeps its value
        case.we(addr, data)
        return
    case.w(addr, data)
    regs_file.values[addr] = data & regs_file.rw[addr]


def template_access(case, regs_file, rng):
    reg = case.reg
    choice = rng.random()
    if choice < 0.25:
        address = int(rng.integers(0, 64))
        case.w(reg.ACQ_WINDOW + ACQ_TPL_ADDR, address | (int(rng.integers(0, 1 << 26)) << 6))
        regs_file.template_addr = address
    elif choice < 0.6:
        value = int(rng.integers(0, 1 << 32))
        case.w(reg.ACQ_WINDOW + ACQ_TPL_DATA, value)
        regs_file.template[regs_file.template_addr] = value
        regs_file.template_addr = (regs_file.template_addr + 1) % 64
    elif choice < 0.8:
        case.r(reg.ACQ_WINDOW + ACQ_TPL_ADDR, regs_file.template_addr)
    elif regs_file.template_addr in regs_file.template:
        # template words have no reset value, so only written ones are read
        case.r(reg.ACQ_WINDOW + ACQ_TPL_DATA, regs_file.template[regs_file.template_addr])
        regs_file.template_addr = (regs_file.template_addr + 1) % 64


def random_traffic(case, regs_file, count, idle):
    reg = case.reg
    rng = case.rng
    rw = list(regs_file.rw)
    for _ in range(count):
        choice = rng.random()
        if choice < 0.40:
            random_write(case, regs_file, rw[rng.integers(len(rw))], rng, idle)
        elif choice < 0.60:
            addr = rw[rng.integers(len(rw))]
            if addr in regs_file.values:
                case.r(addr, regs_file.values[addr], regs_file.rw[addr])
            else:
                case.r(addr, 0, regs_file.rw[addr])
        elif choice < 0.68:
            addr = regs_file.state[rng.integers(len(regs_file.state))]
            if rng.random() < 0.3:
                case.w(addr, int(rng.integers(0, 1 << 32)))
            else:
                case.rv(addr)
        elif choice < 0.76:
            addr = regs_file.read_only[rng.integers(len(regs_file.read_only))]
            if rng.random() < 0.5:
                case.we(addr, int(rng.integers(0, 1 << 32)))
            else:
                case.rv(addr)
        elif choice < 0.84:
            addr = regs_file.unmapped[rng.integers(len(regs_file.unmapped))]
            if rng.random() < 0.5:
                case.we(addr, int(rng.integers(0, 1 << 32)))
            else:
                case.re(addr)
        elif choice < 0.94:
            template_access(case, regs_file, rng)
        else:
            # write-only registers read 0; an empty-cache command, never an abort of the request
            offset = ACQ_WRITE_ONLY[rng.integers(2)]
            if rng.random() < 0.5 or offset == ACQ_WRITE_ONLY[0]:
                case.r(reg.ACQ_WINDOW + offset, 0)
            else:
                case.w(reg.ACQ_WINDOW + offset, 1 << reg.ACTRL_CACHE_CLEAR)


def push_bounded(case, regs_file):
    """Pushes the random staging registers as one request of bounded size: N = 4,096, one segment and
    one cell, one sample a point, an LFSR code and no handoff."""
    reg = case.reg
    rng = case.rng
    fields = {
        0x00: (int(rng.integers(0, 4)) | (int(rng.integers(0, 8)) << 4) | (12 << 8) | (1 << 16)
               | (int(rng.integers(0, 2)) << 24)),
        0x04: 1 << 31,
        0x30: 1 | (1 << 16),
        0x38: regs_file.values.get(reg.ACQ_WINDOW + 0x38, 0) & ~(1 << 8) & 0x313F,
    }
    if rng.random() < 0.5:
        # a coarse shift inside the bins, so the request is searched rather than invalid
        fields[0x2C] = int(rng.integers(-8, 8)) & 0xFFFF
    for offset, value in fields.items():
        case.w(reg.ACQ_WINDOW + offset, value)
        regs_file.values[reg.ACQ_WINDOW + offset] = value & regs_file.rw[reg.ACQ_WINDOW + offset]
    case.w(reg.ACQ_WINDOW + reg.ACQ_PUSH, 1)


def refused_push(case, regs_file):
    """A push with LOG2N below 12, which the specification refuses."""
    reg = case.reg
    addr = reg.ACQ_WINDOW + 0x00
    value = (regs_file.values.get(addr, 0) & ~0xF00) | (11 << 8)
    case.w(addr, value)
    regs_file.values[addr] = value & regs_file.rw[addr]
    case.we(reg.ACQ_WINDOW + reg.ACQ_PUSH, 1)


def satellites():
    return [Satellite(0, (0x0321, 0x1ACE), (0x0F0F, 0x2222), CODE_LEN, 900.0, 520, amplitude=1.2),
            Satellite(1, (0x1234, 0x0777), (0x3001, 0x0135), CODE_LEN, -1700.0, 333, amplitude=1.2, phase=0.7)]


def build(case):
    reg = case.reg
    case.params.update(axi_latency=40, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    case.noise(SAMPLES + 64)
    sats = satellites()
    for sat in sats:
        sat.render(case)
    regs_file = Registers(case)
    idle = [ch for ch in range(64) if ch not in ACTIVE]

    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    case.queue(0, RING_BASE, RING_SIZE)
    host = acqcase.setup(case, interrupts=False)
    for channel, index in ACTIVE.items():
        start, frac, phase = sats[index].aligned_start(600)
        case.start_channel(channel, sats[index].words(case, start, frac, phase, sec))
    case.epochs(3000, 4096)
    # the monitor aids channel 0 after reset, which is active here
    aid = case.reg.CODELESS_WINDOW + MON_AID
    case.w(aid, idle[-1])
    regs_file.values[aid] = idle[-1]

    random_traffic(case, regs_file, ACCESSES, idle)
    refused_push(case, regs_file)
    push_bounded(case, regs_file)
    random_traffic(case, regs_file, ACCESSES, idle)
    refused_push(case, regs_file)

    # The blanker and notch slices of inputs 4 and 5 get traffic of their own after the rest, so
    # the draws for inputs 0 to 3 stay those of the four-input map
    extra = Registers(case, inputs=range(4, case.num_inputs), slices_only=True)
    if extra.rw:
        extra.template = regs_file.template
        extra.template_addr = regs_file.template_addr
        random_traffic(case, extra, ACCESSES // 4, idle)
        regs_file.template_addr = extra.template_addr

    # every read-write register once more, and the request's record in the ring
    for registers in (regs_file, extra):
        for addr, mask in sorted(registers.rw.items()):
            case.r(addr, registers.values.get(addr, 0), mask)
    case.wait(SAMPLES - 600)
    host.read(reg.ACQ_NEXT_SEQ, 1)
    host.read(reg.ACQ_REFUSED_COUNT, 2)
    host.read(reg.ACQ_DONE_COUNT, 1)
    case.r(case.queue_reg(2, reg.Q_WRITE_IDX), 32)

    case.check("host_log")
    case.check("dumps", min_dumps=10)
    case.check("model")
