"""A channel stopped and started on a new code while its last dump still waits in the mailbox behind 63 others."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (E5B_CHIP_RATE, carrier_rate_word, code_rate_word, e5b_code, first_dump_sample,  # noqa: E402
                    load_localparams, plain_secondary)

SAMPLES = 8600
CODE_LEN = 255
TARGET = 63
# Far enough out for 64 starts of 25 writes each
START = 2600
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
EPOCH_START = 3200
EPOCH_PERIOD = 4096
# Profile 1 has no loop gains, so every channel keeps its start rates and all 64 dump on the same samples
OPEN_PROFILE = 1


def stop_sample():
    """The target's third dump, which every channel shares."""
    return first_dump_sample(START, 3 * CODE_LEN, code_rate_word(E5B_CHIP_RATE))


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=60, axi_aw_stall=10, axi_w_stall=10, axi_b_stall=10)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(OPEN_PROFILE, [0] * 16)
    case.queue(0, RING_BASE, RING_SIZE)

    for channel in range(64):
        code = e5b_code(0x0040 + channel, 0x1000 + 3 * channel)
        case.start_channel(channel, case.channel_words(CODE_LEN, code, fe_input=channel % 4, profile=OPEN_PROFILE,
                                                       sec=sec, code_rate=code_rate_word(E5B_CHIP_RATE),
                                                       start_sample=START))
    case.epochs(EPOCH_START, EPOCH_PERIOD)

    # The new words go into the shadow ahead, which leaves the running context alone. Then a stop that takes
    # effect just after the shared dump sample, so that dump stays, and the start right behind it.
    dump = stop_sample()
    words = case.channel_words(CODE_LEN, e5b_code(0x2AAA, 0x1555), fe_input=2, profile=OPEN_PROFILE, sec=sec,
                               carr_rate=carrier_rate_word(500.0), code_rate=code_rate_word(E5B_CHIP_RATE),
                               start_sample=dump + 90)
    case.wait(dump - 200)
    for index, value in enumerate(words):
        case.w(case.channel_reg(TARGET, index), value)
    case.wait(dump)
    case.command(TARGET, defs.CMD_STOP)
    case.command(TARGET, defs.CMD_START)
    case.wait(dump + 200)
    case.rv(reg.REG_STALE_COUNT)
    case.rv(case.channel_reg(TARGET, defs.CTX_STATE))
    case.wait(SAMPLES - 150)
    case.rv(reg.REG_STALE_COUNT)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=EPOCH_START, period=EPOCH_PERIOD, active_channels=list(range(64)))])
    case.check("case", module="top_stop_start_mailbox", function="check_mailbox")
    case.check("dumps", min_dumps=64 * 3)
    case.check("model")


def check_mailbox(directory, check, lib):
    """The target's dump of the stop sample reaches the loop only after the START has been answered."""
    reg = load_localparams("jnd_regs.vh")
    commands = [e for e in lib.host_log(directory) if e["command"] == "W" and e["addr"] == reg.REG_CH_CMD
                and e["data"] & 0x3F == TARGET]
    if len(commands) != 3:
        raise lib.Failure(f"{len(commands)} accepted commands to channel {TARGET}, expected START, STOP and START")
    restart = commands[2]
    dump = stop_sample()
    reads = [(int(t[0]), int(t[1])) for t in lib.read_lines(directory / "dumps.txt")]
    shared = [cycle for cycle, channel in reads if channel == TARGET and cycle >= 8 * dump]
    if not shared:
        raise lib.Failure(f"no dump of channel {TARGET} after sample {dump}")
    if shared[0] <= restart["cycle"]:
        raise lib.Failure(f"the loop read the dump at cycle {shared[0]}, before the START answered at cycle "
                          f"{restart['cycle']}, so the case does not reach its point")
    # the dump's update carries the old generation, so it is the one stale update of the run
    stale = [e for e in lib.host_log(directory) if e["command"] == "RV" and e["addr"] == reg.REG_STALE_COUNT]
    if not stale or stale[-1]["data"] != 1:
        raise lib.Failure(f"STALE_COUNT reads {stale[-1]['data'] if stale else None} at the end, expected 1")
    return f"dump read at cycle {shared[0]}, START answered at cycle {restart['cycle']}, one stale update"
