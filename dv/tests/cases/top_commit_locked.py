"""Tap changes committed on tracking channels, one with a dump in the mailbox: phases continue and lock holds (DR-1)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import code_rate_word, first_dump_sample, plain_secondary  # noqa: E402
from top_e5b_track import RING_BASE, RING_SIZE, fast_lock_profile, satellites  # noqa: E402

SAMPLES = 7000


def build(case):
    reg = case.reg
    defs = case.defs
    sats = satellites()
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    starts = {}
    for channel, (name, error) in {0: ("a", 40.0), 13: ("b", -60.0)}.items():
        start, frac, phase = sats[name].aligned_start(400)
        starts[channel] = (start, frac)
        case.start_channel(channel, sats[name].words(case, start, frac, phase, sec, doppler_error=error))
    case.epochs(2500, 4096)

    # Channel 13: commit while its first dump waits in the mailbox (rates are the start rates until then)
    start, frac = starts[13]
    dump = first_dump_sample(start, sats["b"].code_len, code_rate_word(sats["b"].rate), frac)
    case.wait(dump)
    case.w(case.channel_reg(13, defs.CTX_TAPS_LO), (0xE0 << 0) | (0xF8 << 8) | (0x00 << 16) | (0x08 << 24))
    case.command(13, defs.CMD_COMMIT)

    # Channel 0: commit between dumps once it is in phase lock
    case.wait(5600)
    case.w(case.channel_reg(0, defs.CTX_TAPS_LO), (0xE0 << 0) | (0xE8 << 8) | (0x00 << 16) | (0x18 << 24))
    case.command(0, defs.CMD_COMMIT)
    case.wait(6900)
    case.r(case.channel_reg(0, defs.CTX_STATE), 0x0102, 0xFF07)
    case.r(case.channel_reg(13, defs.CTX_STATE), 0x0102, 0xFF07)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)

    case.check("host_log")
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=[0, 13])
    case.check("model")
