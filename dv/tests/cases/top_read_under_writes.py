"""Reads issued into a continuous write stream, each answered within the specification's bound."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import plain_secondary, tracking_profile  # noqa: E402
from top_sym_fifo_full import CODE_LEN, satellites  # noqa: E402

SAMPLES = 4200
STREAM_WRITES = 1500
STREAM_START = 1200
# Bounds of the specification: under traffic in the other direction, and into an idle slave
TRAFFIC_BOUND = 520
IDLE_BOUND = 260
READ_CHANNEL = 41
STREAM_CHANNEL = 40
READ_PROFILE = 2
STREAM_PROFILE = 3
MEAS_BASE = 0x0003_0000
MEAS_SIZE = 0x0000_4000
SYMBOL_BASE = 0x0005_0000
SYMBOL_SIZE = 0x0000_1000
EPOCH = 2000


def build(case):
    reg = case.reg
    defs = case.defs
    case.params["host_skew"] = 0
    sats = {channel: sat for channel, sat in satellites().items() if channel in (0, 1, 2)}
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    # Tracking channels keep the engines and their context port busy
    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    case.profile(0, profile)
    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))

    # Values the reads will find
    read_words = [0x1357_0000 + 0x111 * word for word in range(8)]
    for word, value in enumerate(read_words):
        case.w(case.channel_reg(READ_CHANNEL, word), value)
    case.w(case.blanker_reg(1, reg.BLANK_THRESHOLD), 0x0A5)
    case.profile(READ_PROFILE, [0x0BAD_0000 + word for word in range(16)])
    case.w(reg.REG_SCRATCH, 0x5A5A_1234)
    case.queue(defs.Q_MEAS, MEAS_BASE, MEAS_SIZE)
    case.queue(defs.Q_SYM, SYMBOL_BASE, SYMBOL_SIZE)
    case.epochs(EPOCH, 4096)
    case.w(reg.REG_MCODE_ADDR, 0x100)

    # Writes to a channel window, the code RAM, a blanker, a loop profile and a host register
    pairs = [(case.channel_reg(STREAM_CHANNEL, 3), 0x0000_1000),
             (reg.REG_MCODE_DATA_HI, 0x00C0_0000),
             (reg.REG_MCODE_DATA_LO, 0x00D0_0000),
             (case.blanker_reg(2, reg.BLANK_GUARD), 0x0008_0004),
             (reg.PROF_BASE + reg.PROF_STRIDE * STREAM_PROFILE + 4 * 5, 0x0000_0100),
             (case.channel_reg(STREAM_CHANNEL, 7), 0x0200_0000),
             (reg.REG_SCRATCH, 0x7700_0000)]
    case.wait(STREAM_START)
    case.stream(STREAM_WRITES, pairs)
    targets = [(reg.REG_ID, reg.ID_VALUE), (case.blanker_reg(1, reg.BLANK_THRESHOLD), 0x0A5),
               (reg.PROF_BASE + reg.PROF_STRIDE * READ_PROFILE + 4 * 6, 0x0BAD_0006)]
    targets += [(case.channel_reg(READ_CHANNEL, word), value) for word, value in enumerate(read_words)]
    for round_number in range(6):
        for addr, value in targets:
            case.rl(addr, value, bound=TRAFFIC_BOUND)
    case.stream_end()

    # Into an idle slave
    for addr, value in targets:
        case.rl(addr, value, bound=IDLE_BOUND)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("meas_sets", ring_base=MEAS_BASE, ring_size=MEAS_SIZE,
               groups=[dict(count=1, start=EPOCH, period=4096, active_channels=list(sats))])
    case.check("case", module="top_read_under_writes", function="check_latency")
    case.check("model")


def check_latency(directory, check, lib):
    """Every read was measured, each one overlapped the stream, and the stream kept the write side busy."""
    lines = lib.read_lines(Path(directory) / "read_latency.txt")
    log = lib.host_log(Path(directory))
    writes = [e for e in log if e["command"] == "W" and e["cycle"] >= 8 * STREAM_START]
    measured = [(int(tokens[1]), int(tokens[2]), int(tokens[3])) for tokens in lines]
    expected_reads = 6 * 11 + 11
    if len(measured) != expected_reads:
        raise lib.Failure(f"{len(measured)} read latencies logged, expected {expected_reads}")
    under = measured[:6 * 11]
    stream_end = writes[STREAM_WRITES - 1]["cycle"] if len(writes) >= STREAM_WRITES else None
    if stream_end is None:
        raise lib.Failure(f"{len(writes)} stream writes logged, expected at least {STREAM_WRITES}")
    if under[-1][2] > stream_end:
        raise lib.Failure(f"the last read under traffic ended in cycle {under[-1][2]}, after the stream ({stream_end})")
    worst = max(latency for latency, _, _ in under)
    idle = max(latency for latency, _, _ in measured[6 * 11:])
    print(f"FIGURE read latency under a write stream: worst {worst} cycles (bound {TRAFFIC_BOUND}), "
          f"into an idle slave: worst {idle} cycles (bound {IDLE_BOUND})")
    return f"{len(under)} reads under {STREAM_WRITES} writes, worst {worst} cycles, idle worst {idle} cycles"
