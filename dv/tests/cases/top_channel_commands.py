"""Channel commands: refusals, arm and stop, shadow writes with a commit pending, a channel that never dumps (DR-5, DR-7, DR-13)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (E5B_CHIP_RATE, carrier_rate_word, code_rate_word, e5b_code, first_dump_sample,  # noqa: E402
                    plain_secondary, tracking_profile)

SAMPLES = 3400
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(63 / 0.25 / 56.25e6))
    case.queue(0, RING_BASE, RING_SIZE)
    refused = 0

    def state(channel, value, mask=0x1F):
        case.r(case.channel_reg(channel, defs.CTX_STATE), value, mask)

    def words(start, code_rate=code_rate_word(0.25), init=0x0123):
        return case.channel_words(63, e5b_code(init, 0x3ABC), fe_input=1, sec=sec, carr_rate=carrier_rate_word(700.0),
                                  code_rate=code_rate, start_sample=start)

    # Commands that an idle channel refuses
    for op in (defs.CMD_STOP, defs.CMD_COMMIT, defs.CMD_RESTART):
        case.command(4, op, refused=True)
        refused += 1
    state(4, 0)

    # A start inside the lead and a start in the past are refused
    case.wait(100)
    for index in range(24):
        case.w(case.channel_reg(4, index), words(130)[index])
    case.command(4, defs.CMD_START, refused=True)
    case.w(case.channel_reg(4, defs.CTX_START_SAMPLE_LO), 50)
    case.command(4, defs.CMD_START, refused=True)
    refused += 2
    state(4, 0)

    # Armed: start again and commit are refused, stop cancels
    case.w(case.channel_reg(4, defs.CTX_START_SAMPLE_LO), 400)
    case.command(4, defs.CMD_START)
    state(4, 1, 0x3)
    case.command(4, defs.CMD_START, refused=True)
    case.command(4, defs.CMD_COMMIT, refused=True)
    refused += 2
    case.command(4, defs.CMD_STOP)
    state(4, 0, 0x3)

    # Start for real on a new code, then commit a tap change: shadow writes wait for the apply
    start = 600
    case.start_channel(4, words(start, init=0x2AAA))
    case.wait(start + 10)
    state(4, 2, 0x3)
    case.w(case.channel_reg(4, defs.CTX_TAPS_LO), 0x20100000 | 0xF0E0)
    case.command(4, defs.CMD_COMMIT)
    state(4, 0x6, 0x7)
    case.we(case.channel_reg(4, defs.CTX_TAPS_HI), 0x30)
    case.command(4, defs.CMD_COMMIT)
    dump = first_dump_sample(start, 63, code_rate_word(0.25))
    case.wait(dump + 4)
    state(4, 0x2, 0x7)
    case.w(case.channel_reg(4, defs.CTX_TAPS_HI), 0x30)

    # Commit, restart and commit again leave one restart, which bumps the generation at the next dump
    case.w(case.channel_reg(4, defs.CTX_CODE_RATE), code_rate_word(0.26))
    case.command(4, defs.CMD_COMMIT)
    case.command(4, defs.CMD_RESTART)
    state(4, 0x8, 0x8)
    case.command(4, defs.CMD_COMMIT)
    state(4, 0x8, 0x8)
    case.wait(dump + 300)
    state(4, 0x0402, 0xFF0F)

    # A channel with a zero code rate never dumps, yet a stop frees it and it starts again
    case.start_channel(9, words(1400, code_rate=0))
    case.wait(1500)
    state(9, 2, 0x3)
    case.command(9, defs.CMD_STOP)
    state(9, 0, 0x3)
    case.start_channel(9, words(1700, code_rate=code_rate_word(E5B_CHIP_RATE), init=0x0F0F))
    case.epochs(2600, 4096)
    case.wait(3300)
    state(9, 2, 0x3)
    case.r(reg.REG_REFUSED_COUNT, refused)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_CMD_REFUSED, 1 << reg.INT_CMD_REFUSED)

    idle = [ch for ch in range(64) if ch not in (4, 9)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=2600, period=4096, active_channels=[4, 9])])
    case.check("model")
