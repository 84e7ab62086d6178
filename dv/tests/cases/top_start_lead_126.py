"""A start at exactly the minimum lead while 126 memory-code streams enter new words on its first sample (DR-21).

Channels 0 to 62 run memory codes on pilot and data at 2.0 chips per sample (code rate
0x7FFFFFFF), all from one start sample with a half-chip fraction, so every one of the 126 streams
enters a new 64-chip word on the same sample, once every 32 samples. Channel 63 is then started
on such a sample with START_SAMPLE exactly START_LEAD after the sample count at its command, on
memory codes whose first two words straddle the end of the RAM.

The sample count at a command depends on the latency of CH_CMD, so the case offers a ladder of
starts: attempt i waits for a sample W_i and asks for START_SAMPLE = W_i + START_LEAD - 1 + i, so
the lead grows by one per attempt from at most START_LEAD - 1. Every attempt lands on a boundary
sample of the 126 streams. The first accepted attempt must have a lead of exactly START_LEAD, and
the one before it exactly START_LEAD - 1, refused with SLVERR, CMD_REFUSED and REFUSED_COUNT; the
later attempts find the channel armed and are refused too. Every answer, count and dump is judged
by the model, and channel 63's first dump must be bit-exact.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import carrier_rate_word, plain_secondary, tracking_profile  # noqa: E402
from top_e6_mcode_wrap import memory_words  # noqa: E402

CODE_LEN = 1024
FULL_RATE = 0x7FFFFFFF
HALF_CHIP = 0x8000_0000
WORD_SAMPLES = 32
RUNNING = 63
LATE = 63
LATE_INPUT = 5
START = 2800
ATTEMPTS = 12
ATTEMPT_FIRST = START + 4 * WORD_SAMPLES
ATTEMPT_SPACING = 3 * WORD_SAMPLES
LATE_PILOT_BASE = 4095
LATE_DATA_BASE = 4000
EPOCH = ATTEMPT_FIRST + ATTEMPTS * ATTEMPT_SPACING + 700
SAMPLES = EPOCH + 200
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000


def attempts(case):
    """(wait sample, START_SAMPLE) of every attempt; START_SAMPLE - wait runs from START_LEAD - 1 up."""
    lead = case.defs.START_LEAD
    plan = []
    for index in range(ATTEMPTS):
        start = ATTEMPT_FIRST + index * ATTEMPT_SPACING
        plan.append((start - (lead - 1 + index), start))
    return plan


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(samples=SAMPLES, axi_latency=100, host_skew=0)
    case.noise(SAMPLES + 64)

    # Sixteen codes for the running channels, and channel 63's pair at the top of the RAM
    bases = []
    for code in range(16):
        base = 128 * code + 5
        case.memory_code(base, [int(c) for c in case.rng.integers(0, 2, CODE_LEN)])
        bases.append(base)
    late_pilot = [int(c) for c in case.rng.integers(0, 2, CODE_LEN)]
    late_data = [int(c) for c in case.rng.integers(0, 2, CODE_LEN)]
    for base, chips in ((LATE_PILOT_BASE, late_pilot), (LATE_DATA_BASE, late_data)):
        case.w(reg.REG_MCODE_ADDR, base)
        for value in memory_words(chips):
            case.w(reg.REG_MCODE_DATA_HI, value >> 32)
            case.w(reg.REG_MCODE_DATA_LO, value & 0xFFFFFFFF)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(CODE_LEN / 2.0 / 56.25e6))
    case.queue(0, RING_BASE, RING_SIZE)
    memory = (1 << defs.CFG_PILOT_MEM) | (1 << defs.CFG_DATA_MEM)
    for channel in range(RUNNING):
        pilot = (bases[channel % 8], 0, 0, 0, 0, 0)
        data = (bases[8 + channel // 8], 0, 0, 0, 0, 0)
        words = case.channel_words(CODE_LEN, pilot, data, data_en=True, sec=sec,
                                   carr_rate=carrier_rate_word(-2500.0 + 83.0 * channel), code_rate=FULL_RATE,
                                   start_frac=HALF_CHIP, start_sample=START)
        words[defs.CTX_CFG] |= memory | case.input_cfg(channel % 6)
        case.start_channel(channel, words)
    case.r(reg.REG_REFUSED_COUNT, 0)

    # Channel 63's shadow, then the ladder of starts
    words = case.channel_words(CODE_LEN, (LATE_PILOT_BASE, 0, 0, 0, 0, 0), (LATE_DATA_BASE, 0, 0, 0, 0, 0),
                               data_en=True, sec=sec, carr_rate=0, code_rate=FULL_RATE, start_frac=HALF_CHIP,
                               start_sample=ATTEMPT_FIRST)
    words[defs.CTX_CFG] |= memory | case.input_cfg(LATE_INPUT)
    for index, value in enumerate(words):
        case.w(case.channel_reg(LATE, index), value)
    plan = attempts(case)
    for wait, start in plan:
        case.w(case.channel_reg(LATE, defs.CTX_START_SAMPLE_LO), start)
        case.w(reg.REG_INT_STATUS, 1 << reg.INT_CMD_REFUSED)
        case.wait(wait)
        case.wv(reg.REG_CH_CMD, (defs.CMD_START << reg.CMD_OP_LSB) | (LATE << reg.CMD_CH_LSB))
        case.rv(reg.REG_REFUSED_COUNT)
        case.rv(reg.REG_INT_STATUS)
        case.rv(case.channel_reg(LATE, defs.CTX_STATE))

    case.epochs(EPOCH, 4096)
    case.wait(EPOCH + 150)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)

    case.check("host_log")
    case.check("case", module="top_start_lead_126", function="check_ladder", plan=plan, lead=defs.START_LEAD,
               channel=LATE, cmd=reg.REG_CH_CMD, int_status=reg.REG_INT_STATUS, refused_bit=reg.INT_CMD_REFUSED)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=EPOCH, period=4096, active_channels=list(range(64)))])
    case.check("dumps", channels=[LATE], min_dumps=1)
    case.check("dumps", min_dumps=RUNNING * 3)
    case.check("model")


def check_ladder(directory, check, lib):
    """The accepted start had a lead of exactly START_LEAD and the attempt before it START_LEAD - 1."""
    log = lib.host_log(directory)
    commands = [e for e in log if e["addr"] == check["cmd"] and e["command"] in ("W", "WE")
                and (e["data"] & 0x3F) == check["channel"]]
    if len(commands) != len(check["plan"]):
        raise lib.Failure(f"{len(commands)} START commands of channel {check['channel']} in the log, "
                          f"{len(check['plan'])} in the case")
    leads = [start - entry["sample"] for entry, (_, start) in zip(commands, check["plan"])]
    accepted = [index for index, entry in enumerate(commands) if entry["resp"] == "OKAY"]
    if len(accepted) != 1:
        raise lib.Failure(f"attempts {accepted} accepted (leads {leads}), expected exactly one")
    first = accepted[0]
    if leads[first] != check["lead"]:
        raise lib.Failure(f"the accepted start had a lead of {leads[first]} samples, not {check['lead']}, so the case "
                          f"does not test the minimum lead (leads {leads})")
    if first == 0 or leads[first - 1] != check["lead"] - 1 or commands[first - 1]["resp"] != "SLVERR":
        raise lib.Failure(f"no refused attempt at a lead of {check['lead'] - 1} right before the accepted one "
                          f"(leads {leads})")

    # CMD_REFUSED, cleared before each attempt, is read set after the refused one
    reads = [e for e in log if e["addr"] == check["int_status"] and e["command"] == "RV"]
    bit = 1 << check["refused_bit"]
    after = [r for r in reads if r["cycle"] > commands[first - 1]["cycle"]]
    if not after or not after[0]["data"] & bit:
        raise lib.Failure("CMD_REFUSED not set after the attempt at a lead of "
                          f"{check['lead'] - 1}")
    after = [r for r in reads if r["cycle"] > commands[first]["cycle"]]
    if not after or after[0]["data"] & bit:
        raise lib.Failure("CMD_REFUSED set after the accepted start")
    return (f"attempt {first} accepted at a lead of {leads[first]}, attempt {first - 1} refused at "
            f"{leads[first - 1]} (leads {leads})")
