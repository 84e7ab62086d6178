"""Spacing rule of pilot dumps in phase lock, sync, locked and pull-in, at one chip per sample."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import e5b_code, first_dump_sample, load_localparams, plain_secondary, warm_word  # noqa: E402

SAMPLES = 6700
RING_BASE = 0x0001_0000
RING_SIZE = 0x0001_0000
EPOCH_FIRST = 1100
ONE_CHIP = 1 << 30
PULL_IN, PHASE_LOCK, SYNC, LOCKED = 0, 1, 2, 3
DUMP_SPACING_MIN = 100
SYNC_SPACING_MIN = 2560
# Reads see an event on a dump sample within this many samples (700 cycles)
EVENT_LAG = 88

# channel: (code length, warm ladder or None, start sample, inits of the code). The early ones run
# alone first, so a read shows that sync, locked and pull-in at 105 samples raise nothing.
EARLY = {2: (105, SYNC, 400, (0x0123, 0x3ABC)), 3: (150, SYNC, 400, (0x0456, 0x1111)),
         4: (105, LOCKED, 400, (0x0789, 0x2222)), 7: (105, None, 400, (0x0ABC, 0x3333))}
LATE = {0: (105, PHASE_LOCK, 1200, (0x1F00, 0x00F1)), 1: (2559, PHASE_LOCK, 1200, (0x1234, 0x0FED)),
        5: (99, None, 1200, (0x2345, 0x0CBA)), 6: (2560, PHASE_LOCK, 1200, (0x3456, 0x0A98))}
CHANNELS = {**EARLY, **LATE}

# host program, in samples
READ_EARLY = 1000
START_LATE = 1010
STOP_PULL_IN = 1840
CLEAR = 2000
READ_SET = 2300
RESTART = 2500
STOP_ALL = 6400
READ_FINAL = 6600
RESTARTED = {0: PHASE_LOCK, 2: SYNC}


def warm_of(case, ladder):
    if ladder is None:
        return 0
    # sync in the short stage keeps the state for two more dumps, locked needs both wipe and long
    return warm_word(case, ladder=ladder, wipe=ladder in (SYNC, LOCKED), long=ladder == LOCKED)


def profile_words():
    """Every gain 0, so dumps stay on the code grid. LOCK_COUNT and LOSS_COUNT of 255 and secondary sync
    off leave the ladder where the start puts it, but for sync, which moves on to locked."""
    words = [0] * 16
    words[11] = 255 | (255 << 8)
    words[12] = 255
    return words


def build(case):
    reg = case.reg
    d = case.defs
    case.build(engines=1)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, profile_words())
    case.queue(0, RING_BASE, RING_SIZE)
    for channel, (length, ladder, start, inits) in CHANNELS.items():
        words = case.channel_words(length, e5b_code(*inits), sec=sec, data_en=True, code_rate=ONE_CHIP,
                                   start_sample=start, warm=warm_of(case, ladder))
        for index, value in enumerate(words):
            case.w(case.channel_reg(channel, index), value)
    for channel in EARLY:
        case.command(channel, d.CMD_START)
    case.epochs(EPOCH_FIRST, 4096)

    case.wait(READ_EARLY)
    case.rv(reg.REG_SPACING_COUNT)
    case.rv(reg.REG_INT_STATUS)
    case.wait(START_LATE)
    for channel in LATE:
        case.command(channel, d.CMD_START)

    case.wait(STOP_PULL_IN)
    case.command(5, d.CMD_STOP)
    case.wait(CLEAR)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_DUMP_SPACING)
    case.rv(reg.REG_INT_STATUS)
    case.wait(READ_SET)
    case.rv(reg.REG_INT_STATUS)
    case.rv(reg.REG_SPACING_COUNT)

    case.wait(RESTART)
    for channel, ladder in RESTARTED.items():
        case.w(case.channel_reg(channel, d.CTX_WARM), warm_of(case, ladder))
        case.command(channel, d.CMD_RESTART)

    case.wait(STOP_ALL)
    for channel in CHANNELS:
        if channel != 5:
            case.command(channel, d.CMD_STOP)
    case.wait(READ_FINAL)
    case.rv(reg.REG_SPACING_COUNT)
    case.rv(reg.REG_INT_STATUS)
    case.rv(reg.REG_STALE_COUNT)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("dumps", min_dumps=200)
    case.check("model")
    case.check("case", module="top_spacing_phase_lock", function="check_spacing")


def command_samples(log, reg):
    """Sample count at each channel command, by (channel, op) in order."""
    found = {}
    for entry in log:
        if entry["command"] == "W" and entry["addr"] == reg["REG_CH_CMD"] and entry["resp"] == "OKAY":
            channel = entry["data"] & 0x3F
            op = (entry["data"] >> reg["CMD_OP_LSB"]) & 7
            found.setdefault((channel, op), []).append(entry["sample"])
    return found


def expected_events(commands, defs):
    """(dump sample, channel) of every pilot dump that breaks the rule, from the stimulus.

    The gains are 0, so dumps fall exactly on the code grid, and the ladder never moves but for
    sync, which becomes locked on the second dump whose integration had wipe and the long stage.
    """
    events = []
    for channel, (length, ladder, start, _) in CHANNELS.items():
        first = first_dump_sample(start, length, ONE_CHIP)
        stop = commands[(channel, defs["CMD_STOP"])][0]
        restart = commands.get((channel, defs["CMD_RESTART"]), [None])[0]
        applied = None
        if restart is not None:
            applied = first + length * -(-(restart + 1 - first) // length)
        previous = None
        in_force = 0
        since_start = 0
        for dump in range(first, stop + 1, length):
            since_start += 1
            if since_start > 1:
                gap = dump - previous
                if gap < DUMP_SPACING_MIN or (gap < SYNC_SPACING_MIN and in_force == PHASE_LOCK):
                    events.append((dump, channel))
            previous = dump
            if dump == applied:
                # the restart applies here: status 0 until an update of the new generation applies,
                # and this dump's own update is stale
                ladder = RESTARTED[channel]
                in_force = 0
                since_start = 0
                continue
            # this dump's update is in force on the next one (84 samples later, before it)
            if ladder == SYNC and since_start >= 3:
                ladder = LOCKED
            in_force = PULL_IN if ladder is None else ladder
    return sorted(events)


def count_window(events, sample):
    return (sum(1 for x, _ in events if x + EVENT_LAG < sample), sum(1 for x, _ in events if x <= sample))


def check_spacing(directory, check, lib):
    """SPACING_COUNT and DUMP_SPACING against the rule applied to the stimulus."""
    reg = vars(load_localparams("jnd_regs.vh"))
    defs = vars(load_localparams("jnd_defs.vh"))
    for name, value in (("DUMP_SPACING_MIN", DUMP_SPACING_MIN), ("SYNC_SPACING_MIN", SYNC_SPACING_MIN),
                        ("LADDER_PHASE_LOCK", PHASE_LOCK), ("LADDER_SYNC", SYNC)):
        if defs[name] != value:
            raise lib.Failure(f"{name} is {defs[name]} in the include file, the case was written for {value}")
    log = [e for e in lib.host_log(directory) if e["resp"] == "OKAY"]
    commands = command_samples(log, reg)
    for channel in CHANNELS:
        starts = commands.get((channel, defs["CMD_START"]), [])
        if len(starts) != 1 or starts[0] + defs["START_LEAD"] > CHANNELS[channel][2]:
            raise lib.Failure(f"channel {channel}: start commands at {starts}, the case needs one within the lead")
    events = expected_events(commands, defs)
    by_channel = {channel: [x for x, c in events if c == channel] for channel in CHANNELS}
    phase_lock = sum(len(by_channel[c]) for c in (0, 1))
    if by_channel[6] or any(by_channel[c] for c in (2, 3, 4, 7)) or not phase_lock or not by_channel[5]:
        raise lib.Failure(f"the stimulus no longer gives the intended breaks: {by_channel}")

    lines = []
    clear = None
    spacing_bit = 1 << reg["INT_DUMP_SPACING"]
    for entry in log:
        s = entry["sample"]
        if entry["command"] == "W" and entry["addr"] == reg["REG_INT_STATUS"] and entry["data"] & spacing_bit:
            clear = s
        if entry["command"] != "RV":
            continue
        if entry["addr"] == reg["REG_SPACING_COUNT"]:
            lo, hi = count_window(events, s)
            if not lo <= entry["data"] <= hi:
                raise lib.Failure(f"SPACING_COUNT {entry['data']} at sample {s}, expected {lo}"
                                  + (f" to {hi}" if hi != lo else ""))
            lines.append(f"SPACING_COUNT {entry['data']} at {s}")
        elif entry["addr"] == reg["REG_INT_STATUS"]:
            since = -10 if clear is None else clear
            sure = any(x > since + 1 and x + EVENT_LAG < s - 1 for x, _ in events)
            maybe = any(x + EVENT_LAG >= since - 1 and x <= s + 1 for x, _ in events)
            seen = bool(entry["data"] & spacing_bit)
            if (sure and not seen) or (seen and not maybe):
                raise lib.Failure(f"DUMP_SPACING {int(seen)} at sample {s}, the rule gives "
                                  f"{'1' if sure else '0'} since the last clear")
            lines.append(f"DUMP_SPACING {int(seen)} at {s}")
    final = [e for e in log if e["command"] == "RV" and e["addr"] == reg["REG_SPACING_COUNT"]]
    if len(final) != 3 or final[-1]["data"] != len(events):
        raise lib.Failure(f"final SPACING_COUNT {[e['data'] for e in final]}, expected {len(events)}")
    lines.append(f"{phase_lock} breaks in phase lock, {len(by_channel[5])} below {DUMP_SPACING_MIN} samples, "
                 "none in sync, locked or pull-in at 105 samples or at 2,560")
    return "; ".join(lines)
