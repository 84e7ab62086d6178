"""PPS_WIDTH lowered while a PPS pulse is high, below the cycles that pulse has already been high: every
later edge still rises on time and every later pulse has the new width."""

SAMPLES = 1300
NEXT = 2000
PERIOD = 1500
OLD_WIDTH = 400
NEW_WIDTH = 100
EDGES = 6
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
EPOCH = 200


def build(case):
    reg = case.reg
    case.params.update(host_skew=0)
    case.noise(SAMPLES + 64)
    case.w(reg.REG_PPS_NEXT_LO, NEXT)
    case.w(reg.REG_PPS_NEXT_HI, 0)
    case.w(reg.REG_PPS_PERIOD, PERIOD)
    case.w(reg.REG_PPS_WIDTH, OLD_WIDTH)
    case.w(reg.REG_PPS_CTRL, 1)

    # One epoch set gives the model check a record, beside its check of the host reads
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(EPOCH, 4096)

    # About 250 cycles into the first pulse
    case.wait((NEXT + 250) // 8)
    case.w(reg.REG_PPS_WIDTH, NEW_WIDTH)
    case.r(reg.REG_PPS_WIDTH, NEW_WIDTH)
    case.wait(SAMPLES - 20)

    case.check("host_log")
    case.check("case", module="top_pps_width_write", function="check_pulses", width=reg.REG_PPS_WIDTH)
    case.check("model")


def check_pulses(directory, check, bench):
    """Rises at PPS_NEXT + 1 + k * PPS_PERIOD. The pulse high when the write is answered falls no later
    than the longer of the two widths and no earlier than the shorter width or the write, whichever is
    less, and every pulse that rises after the write is NEW_WIDTH cycles long."""
    written = [e["cycle"] for e in bench.host_log(directory) if e["command"] == "W" and e["addr"] == check["width"]]
    write_cycle = written[-1]
    changes = [(int(t[0]), int(t[1])) for t in bench.read_lines(directory / "pps_log.txt")]
    rises = [c for (c, v), (_, before) in zip(changes[1:], changes) if v == 1 and before == 0]
    falls = [c for (c, v), (_, before) in zip(changes[1:], changes) if v == 0 and before == 1]
    expected = [NEXT + 1 + k * PERIOD for k in range(EDGES)]
    if rises[:EDGES] != expected:
        raise bench.Failure(f"pps rose at {rises[:EDGES + 1]}, expected {expected} (width written in cycle "
                            f"{write_cycle})")
    for rise, fall in zip(rises, falls):
        width = fall - rise
        if rise <= write_cycle < fall:
            low = min(OLD_WIDTH, NEW_WIDTH, write_cycle - rise)
            if not low <= width <= max(OLD_WIDTH, NEW_WIDTH):
                raise bench.Failure(f"pulse from {rise} high for {width} cycles across the write in cycle "
                                    f"{write_cycle}")
        elif rise > write_cycle and width != NEW_WIDTH:
            raise bench.Failure(f"pulse from {rise} high for {width} cycles, expected {NEW_WIDTH}")
    if len(falls) < EDGES:
        raise bench.Failure(f"pps fell {len(falls)} times, expected at least {EDGES}")
    return f"{len(rises)} PPS pulses, width written in cycle {write_cycle} mid-pulse"
