"""Time marks captured on the cycle grid, PPS edges and width, and the time mark in the epoch header."""

SAMPLES = 4800
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
EPOCHS = (600, 600 + 4096)

# The header of epoch n holds the last mark with TMARK <= 8n - 4: the fourth mark is the last one
# that epoch 600 may show, and the fifth is one cycle too late for epoch 4696
MARKS = (1000.3, 2500.7, 4000.5, 8 * EPOCHS[0] - 4 + 0.5, 8 * EPOCHS[1] - 3 + 0.5)


def build(case):
    reg = case.reg
    case.params["time_mark"] = list(MARKS)
    case.noise(SAMPLES + 64)

    case.w(reg.REG_PPS_NEXT_LO, 2000)
    case.w(reg.REG_PPS_NEXT_HI, 0)
    case.w(reg.REG_PPS_PERIOD, 1500)
    case.w(reg.REG_PPS_WIDTH, 100)
    case.w(reg.REG_PPS_CTRL, 1)
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(EPOCHS[0], EPOCHS[1] - EPOCHS[0])
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_TIME_MARK)

    # TMARK is the cycle in which the pin rose (the detection cycle minus 3)
    for index, mark in enumerate(MARKS):
        case.wait(int(mark) // 8 + 20)
        case.r(reg.REG_TMARK_LO, int(mark))
        case.r(reg.REG_TMARK_HI, 0)
        case.r(reg.REG_TMARK_COUNT, index + 1)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_TIME_MARK, 1 << reg.INT_TIME_MARK)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_TIME_MARK)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_TIME_MARK)
    case.wait(SAMPLES - 40)

    case.check("host_log")
    case.check("irq", line=3, high=True, final=0)
    case.check("pps", next=2000, period=1500, width=100, count=3)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=EPOCHS[0], period=EPOCHS[1] - EPOCHS[0],
                            tmark=[(1, int(MARKS[3])), (1, int(MARKS[3]))], idle_channels=list(range(64)))])
    case.check("model")
