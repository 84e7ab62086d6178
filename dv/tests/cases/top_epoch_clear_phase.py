"""EPOCH_CTRL cleared in the sample before an epoch, at every phase of that sample, and in the epoch sample."""

SAMPLES = 2200
RING_BASE = 0x0002_0000
RING_SIZE = 0x0001_0000
TRIAL_SPACING = 160
FIRST_TRIAL = 100
START_AHEAD = 40

# Per trial, the sample (before the epoch) to wait for and the reads of SCRATCH that follow, so that
# the clear is answered in each phase of the sample before the epoch, then in the epoch sample and
# two samples before it. With the host's skew off a read takes five cycles, and the check below
# fails if the phases are not all covered.
PADDING = ((1, 0), (2, 1), (2, 2), (3, 3), (4, 4), (4, 5), (5, 6), (5, 7), (5, 8), (2, 0))


def build(case):
    reg = case.reg
    case.params.update(axi_latency=20, host_skew=0)
    case.noise(SAMPLES + 64)
    case.queue(0, RING_BASE, RING_SIZE)
    case.w(reg.REG_EPOCH_PERIOD, 4096)
    case.w(reg.REG_EPOCH_START_HI, 0)

    for index, (back, reads) in enumerate(PADDING):
        base = FIRST_TRIAL + TRIAL_SPACING * index
        start = base + START_AHEAD
        case.wait(base)
        case.w(reg.REG_EPOCH_START_LO, start)
        case.w(reg.REG_EPOCH_CTRL, 1)
        case.wait(start - back)
        for _ in range(reads):
            case.r(reg.REG_SCRATCH, 0)
        case.w(reg.REG_EPOCH_CTRL, 0)
    case.wait(SAMPLES - 40)

    case.check("host_log")
    case.check("case", module="top_epoch_clear_phase", function="check_epochs", ring_base=RING_BASE,
               ring_size=RING_SIZE, start_lo=reg.REG_EPOCH_START_LO, ctrl=reg.REG_EPOCH_CTRL)
    case.check("model")


def check_epochs(directory, check, bench):
    """Every arm places its epoch, and a clear answered in sample m stops every epoch after m. So the
    epoch of a trial is in memory exactly when its clear was answered in the epoch sample or later."""
    start = None
    armed = None
    expected = []
    phases = []
    for entry in bench.host_log(directory):
        if entry["command"] != "W":
            continue
        if entry["addr"] == check["start_lo"]:
            start = entry["data"]
        elif entry["addr"] == check["ctrl"] and entry["data"] & 1:
            if start < entry["sample"] + 2:
                raise bench.Failure(f"arm answered in sample {entry['sample']} for start {start} is not ahead")
            armed = start
        elif entry["addr"] == check["ctrl"] and armed is not None:
            phases.append((entry["sample"] - armed, entry["cycle"] % 8))
            if entry["sample"] >= armed:
                expected.append(armed)
            armed = None

    memory, _ = bench.memory_of(bench.bursts(directory), 0)
    seen = []
    offset = 0
    while check["ring_base"] + offset in memory and offset + 2080 <= check["ring_size"]:
        words = bench.ring_words(memory, check["ring_base"], check["ring_size"], offset, 4)
        if bench.field(words[0], 0, 8) != 0x4D:
            raise bench.Failure(f"record set at offset {offset}: type {bench.field(words[0], 0, 8):#x}")
        if bench.field(words[0], 32, 32) != len(seen):
            raise bench.Failure(f"record set at offset {offset}: sequence {bench.field(words[0], 32, 32)}, "
                                f"expected {len(seen)}")
        seen.append(words[1])
        offset += 2080
    cover = sorted({phase for sample, phase in phases if sample == -1})
    if cover != list(range(8)):
        raise bench.Failure(f"clears in the sample before the epoch cover phases {cover} only")
    if seen != expected:
        trials = ", ".join(f"{s:+d}/{p}" for s, p in phases)
        raise bench.Failure(f"epochs {seen}, expected {expected} (clear sample against epoch / phase: {trials})")
    return f"{len(phases)} clears, {len(seen)} epochs as expected"
