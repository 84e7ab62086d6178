"""Commands that meet loop work on one channel: stop on a dump, stop with an update held, restart on a dump."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import carrier_rate_word, code_rate_word, e5b_code, first_dump_sample, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 2600
START = 600
CODE_LEN = 63
CODE_RATE = code_rate_word(0.25)
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(CODE_LEN / 0.25 / 56.25e6))
    case.queue(0, RING_BASE, RING_SIZE)

    def words(channel, start, carr=500.0):
        return case.channel_words(CODE_LEN, e5b_code(0x0100 + channel, 0x2000 + channel), fe_input=channel % 4,
                                  sec=sec, carr_rate=carrier_rate_word(carr), code_rate=CODE_RATE, start_sample=start)

    # Channels 2, 3 and 5 start together, so they share their dump samples
    for channel in (2, 3, 5, 6):
        case.start_channel(channel, words(channel, START))
    dump = first_dump_sample(START, CODE_LEN, CODE_RATE)

    # Channel 5: a restart pending when the dump comes, so the dump's update is for the old generation
    case.wait(dump - 30)
    for word, value in enumerate(words(5, 0, carr=-900.0)[:24]):
        if word in (defs.CTX_CARR_RATE_LO, defs.CTX_CARR_RATE_HI, defs.CTX_CODE_RATE):
            case.w(case.channel_reg(5, word), value)
    case.command(5, defs.CMD_RESTART)
    case.r(case.channel_reg(5, defs.CTX_STATE), 0x0A, 0x0F)

    # Channel 2: stopped on its dump sample, the dump is still issued and its update is stale
    case.wait(dump)
    case.command(2, defs.CMD_STOP)

    # Channel 3: stopped while its update waits for the apply sample, which discards it
    case.wait(dump + 40)
    case.command(3, defs.CMD_STOP)

    case.epochs(dump + defs.UPDATE_DELAY + 10, 4096)
    case.wait(dump + 600)
    case.r(reg.REG_STALE_COUNT, 2)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(case.channel_reg(5, defs.CTX_STATE), 0x0202, 0xFF0F)
    case.r(case.channel_reg(2, defs.CTX_STATE), 0x0200, 0xFF0F)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=dump + defs.UPDATE_DELAY + 10, period=4096, active_channels=[5, 6])])
    case.check("model")
