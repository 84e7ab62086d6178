"""A time mark rising in cycle 0 after the first reset, then one held high through a reset under traffic."""

SAMPLES = 200
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
FIRST_EPOCH = 40
SECOND_EPOCH = 48
EPOCH_PERIOD = 4096
RESET_AT = 560
RESET_CYCLES = 11

FIRST_MARK = 0.3
HELD_FALL = 6
LATER_MARK = 200.6


def header_mark(rises, epoch):
    """Flag and TMARK of the header of `epoch`: the last mark with TMARK <= 8n - 4."""
    shown = [cycle for cycle in sorted(rises) if cycle <= 8 * epoch - 4]
    return (1, shown[-1]) if shown else (0, 0)


def traffic_reset(case, at_cycle, low_cycles, pairs=7):
    """A reset at `at_cycle` while writes of INT_ENABLE and reads of TMARK_COUNT go on, so that one is
    cut and the first one after the release lands in cycle 0."""
    reg = case.reg
    case.wait(at_cycle // 8 - 6)
    case.reset(low_cycles, at_cycle=at_cycle)
    for _ in range(pairs):
        case.w(reg.REG_INT_ENABLE, 1 << reg.INT_TIME_MARK)
        case.rv(reg.REG_TMARK_COUNT)


def build(case):
    reg = case.reg
    event = 1 << reg.INT_TIME_MARK
    case.params.update(axi_latency=60, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    case.mark_after_release(0, FIRST_MARK)
    case.mark_through_reset(1, 2, HELD_FALL)
    case.mark_after_release(1, LATER_MARK)
    case.noise(SAMPLES + 64)

    # The first access lands in cycle 0, while the mark rises
    case.w(reg.REG_INT_ENABLE, event)
    case.rv(reg.REG_TMARK_COUNT)
    case.wait(2)
    case.r(reg.REG_TMARK_COUNT, 1)
    case.r(reg.REG_TMARK_LO, int(FIRST_MARK))
    case.r(reg.REG_TMARK_HI, 0)
    case.r(reg.REG_INT_STATUS, event, event)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(FIRST_EPOCH, EPOCH_PERIOD)

    # The reset cuts the record set, and the mark is high when the reset ends
    traffic_reset(case, RESET_AT, RESET_CYCLES)
    case.r(reg.REG_TMARK_COUNT, 0)
    case.r(reg.REG_TMARK_LO, 0)
    case.r(reg.REG_INT_STATUS, 0, event)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(SECOND_EPOCH, EPOCH_PERIOD)

    # A later mark is counted as usual
    case.wait(int(LATER_MARK) // 8 + 3)
    case.r(reg.REG_TMARK_COUNT, 1)
    case.r(reg.REG_TMARK_LO, int(LATER_MARK))
    case.r(reg.REG_TMARK_HI, 0)
    case.r(reg.REG_INT_STATUS, event, event)
    case.w(reg.REG_INT_STATUS, event)
    case.r(reg.REG_INT_STATUS, 0, event)

    case.check("host_log", allow_lost=True, need_lost=True)
    case.check("reset_hit_master")
    case.check("case", module="top_time_mark_first_cycle", function="check_cut_header", segment=0,
               ring_base=RING_BASE, epoch=FIRST_EPOCH, mark=header_mark([int(FIRST_MARK)], FIRST_EPOCH))
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(segment=1, count=1, start=SECOND_EPOCH, period=EPOCH_PERIOD,
                            tmark=[header_mark([int(LATER_MARK)], SECOND_EPOCH)], idle_channels=list(range(64)))])
    case.check("case", module="top_time_mark_first_cycle", function="check_irq_periods",
               first_counted={"0": int(FIRST_MARK), "1": int(LATER_MARK)})
    case.check("model")


def check_cut_header(directory, check, bench):
    """Header of a record set that a reset cut, from the bursts that were answered before it."""
    memory, _ = bench.memory_of(bench.bursts(directory), check["segment"])
    words = []
    for k in range(4):
        address = check["ring_base"] + 8 * k
        if address not in memory:
            raise bench.Failure(f"header word {k} of epoch {check['epoch']} not written before the reset")
        words.append(memory[address])
    epoch = check["epoch"]
    if bench.field(words[0], 0, 8) != 0x4D or words[1] != epoch or words[2] != 8 * epoch:
        raise bench.Failure(f"header of epoch {epoch}: type {bench.field(words[0], 0, 8):#x}, sample {words[1]}, "
                            f"cycle {words[2]}")
    flag, tmark = check["mark"]
    if bench.field(words[0], 28, 1) != flag or words[3] != tmark:
        raise bench.Failure(f"header of epoch {epoch}: time mark flag {bench.field(words[0], 28, 1)} and TMARK "
                            f"{words[3]}, expected {flag} and {tmark}")
    return f"header of epoch {epoch} in reset period {check['segment']} shows TMARK {tmark}"


def check_irq_periods(directory, check, bench):
    """irq[3], with only TIME_MARK enabled, stays low in every reset period up to the cycle in which the
    first mark that counts rose, and is asserted after it."""
    periods = []
    for cycle, value in ((int(t[0]), int(t[1], 16)) for t in bench.read_lines(directory / "irq_log.txt")):
        if cycle == 0:
            periods.append([])
        if not periods:
            raise bench.Failure("irq_log.txt does not start in cycle 0")
        periods[-1].append((cycle, (value >> 3) & 1))
    for key, rise in check["first_counted"].items():
        period = int(key)
        if period >= len(periods):
            raise bench.Failure(f"no irq log for reset period {period}")
        early = [cycle for cycle, high in periods[period] if high and cycle <= rise]
        if early:
            raise bench.Failure(f"irq[3] asserted in cycle {early[0]} of reset period {period}, before the mark "
                                f"of cycle {rise} could be captured")
        if not any(high for cycle, high in periods[period] if cycle > rise):
            raise bench.Failure(f"irq[3] never asserted in reset period {period} after the mark of cycle {rise}")
    return f"irq[3] follows the counted marks in {len(check['first_counted'])} reset periods"
