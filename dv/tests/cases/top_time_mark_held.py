"""Marks high when a reset ends are not counted, and one rising in cycle 0 after a reset under traffic is."""

from top_time_mark_first_cycle import header_mark, traffic_reset

SAMPLES = 310
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
EPOCH = 40
EPOCH_PERIOD = 4096
TRAFFIC_RESET_AT = 560
RESET_CYCLES = 11

HELD_FALL = 6
LATER_MARK = 100.4
FIRST_CYCLE_MARK = 0.3
# Rises after edge 0 and before edge 1, so it is high when the reset ends
EDGE_ZERO_MARK = -0.5
LAST_MARK = 60.2


def marks_not_counted(case):
    reg = case.reg
    case.wait(2)
    case.r(reg.REG_TMARK_COUNT, 0)
    case.r(reg.REG_TMARK_LO, 0)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_TIME_MARK)


def mark_counted(case, cycle):
    reg = case.reg
    event = 1 << reg.INT_TIME_MARK
    case.wait(int(cycle) // 8 + 3)
    case.r(reg.REG_TMARK_COUNT, 1)
    case.r(reg.REG_TMARK_LO, int(cycle))
    case.r(reg.REG_TMARK_HI, 0)
    case.r(reg.REG_INT_STATUS, event, event)


def build(case):
    reg = case.reg
    event = 1 << reg.INT_TIME_MARK
    case.params.update(axi_latency=60, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    case.mark_through_reset(0, 3, HELD_FALL)
    case.mark_after_release(0, LATER_MARK)
    case.mark_after_release(1, FIRST_CYCLE_MARK)
    case.mark_after_release(2, EDGE_ZERO_MARK)
    case.mark_after_release(2, LAST_MARK)
    case.noise(SAMPLES + 64)

    # First reset: the mark is high through it
    case.w(reg.REG_INT_ENABLE, event)
    case.rv(reg.REG_TMARK_COUNT)
    marks_not_counted(case)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(EPOCH, EPOCH_PERIOD)
    mark_counted(case, LATER_MARK)

    # Reset under traffic, with a mark in cycle 0 after it
    traffic_reset(case, TRAFFIC_RESET_AT, RESET_CYCLES)
    case.r(reg.REG_TMARK_COUNT, 1)
    case.r(reg.REG_TMARK_LO, int(FIRST_CYCLE_MARK))
    case.r(reg.REG_TMARK_HI, 0)
    case.r(reg.REG_INT_STATUS, event, event)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(EPOCH, EPOCH_PERIOD)
    case.wait(EPOCH + 80)

    # A reset of its own, ending while the mark is already high
    case.reset(RESET_CYCLES)
    case.w(reg.REG_INT_ENABLE, event)
    marks_not_counted(case)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(EPOCH, EPOCH_PERIOD)
    mark_counted(case, LAST_MARK)

    case.check("host_log", allow_lost=True, need_lost=True)
    case.check("reset_hit_master")
    case.check("case", module="top_time_mark_first_cycle", function="check_cut_header", segment=0,
               ring_base=RING_BASE, epoch=EPOCH, mark=header_mark([int(LATER_MARK)], EPOCH))
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE, groups=[
        dict(segment=1, count=1, start=EPOCH, period=EPOCH_PERIOD,
             tmark=[header_mark([int(FIRST_CYCLE_MARK)], EPOCH)], idle_channels=list(range(64))),
        dict(segment=2, count=1, start=EPOCH, period=EPOCH_PERIOD,
             tmark=[header_mark([int(LAST_MARK)], EPOCH)], idle_channels=list(range(64)))])
    case.check("case", module="top_time_mark_first_cycle", function="check_irq_periods",
               first_counted={"0": int(LATER_MARK), "1": int(FIRST_CYCLE_MARK), "2": int(LAST_MARK)})
    case.check("model")
