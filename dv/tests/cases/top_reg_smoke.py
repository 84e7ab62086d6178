"""Register smoke: identity, RW, RO and unmapped answers, partial writes, W1C and the first access."""

SAMPLES = 400


def build(case):
    reg = case.reg
    defs = case.defs

    # Identity, first access in cycle 0
    case.r(reg.REG_ID, reg.ID_VALUE)
    case.r(reg.REG_VERSION, reg.VERSION_VALUE)
    # Unit presence bits are checked by top_caps_units
    caps = 8 | ((15 - reg.CAPS_ACQ_LOG2N_BASE) << reg.CAPS_ACQ_LOG2N_LSB)
    case.r(reg.REG_CAPS, caps, 0xF00F)
    case.r(reg.REG_FE_DELAY, defs.FE_DELAY | (defs.UPDATE_DELAY << 8) | (defs.START_LEAD << 16))

    # Plain RW with byte strobes
    case.w(reg.REG_SCRATCH, 0x12345678)
    case.r(reg.REG_SCRATCH, 0x12345678)
    case.w(reg.REG_SCRATCH, 0x0000AB00, 0x2)
    case.r(reg.REG_SCRATCH, 0x1234AB78)
    case.w(reg.REG_SCRATCH, 0xCD0000EF, 0x9)
    case.r(reg.REG_SCRATCH, 0xCD34ABEF)
    case.w(reg.REG_SCRATCH, 0xFFFFFFFF, 0x0)
    case.r(reg.REG_SCRATCH, 0xCD34ABEF)

    # Read-only registers refuse writes and keep their value
    for addr in (reg.REG_ID, reg.REG_VERSION, reg.REG_CAPS, reg.REG_FE_DELAY, reg.REG_LATE_COUNT,
                 reg.REG_REFUSED_COUNT, reg.REG_SAMPLE_LO, reg.REG_CYCLE_LO, reg.REG_TMARK_COUNT,
                 case.cond_reg(0, reg.COND_STROBE), case.queue_reg(0, reg.Q_WRITE_IDX),
                 case.queue_reg(1, reg.Q_STATUS), case.channel_reg(2, defs.CTX_STATE)):
        case.we(addr, 0x5A5A5A5A)
    case.r(reg.REG_ID, reg.ID_VALUE)
    case.r(reg.REG_FE_DELAY, defs.FE_DELAY | (defs.UPDATE_DELAY << 8) | (defs.START_LEAD << 16))
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 0)

    # Unmapped addresses
    for addr in (0x0014, 0x0028, 0x0054, 0x0084, 0x0144, 0x0430, 0x0560, 0x1000, 0x4000, 0xFFFC,
                 case.channel_reg(7, 24), case.channel_reg(7, 31)):
        case.re(addr)
    for addr in (0x0014, 0x1000, 0x4000, 0xFFFC, case.channel_reg(7, 25)):
        case.we(addr, 0xFFFFFFFF)
    case.r(reg.REG_SCRATCH, 0xCD34ABEF)

    # Partial writes to a command, a window and a context answer SLVERR and change nothing
    case.w(case.channel_reg(3, defs.CTX_CFG), 0x11111111)
    case.we(case.channel_reg(3, defs.CTX_CFG), 0x22222222, 0x3)
    case.r(case.channel_reg(3, defs.CTX_CFG), 0x11111111)
    case.we(reg.REG_CH_CMD, (defs.CMD_STOP << reg.CMD_OP_LSB) | 5, 0x1)
    case.we(reg.REG_MCODE_DATA_LO, 0x12345678, 0x7)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 0, 0x7FF07)

    # Shadow words read back as written
    for word in range(24):
        case.w(case.channel_reg(3, word), 0x01010101 * (word + 1) ^ 0xA5000000)
    for word in range(24):
        case.r(case.channel_reg(3, word), 0x01010101 * (word + 1) ^ 0xA5000000)
    case.r(case.channel_reg(3, defs.CTX_STATE), 0, 0xFF1F)

    # Write-only command register reads 0, a refused command is counted
    case.r(reg.REG_CH_CMD, 0)
    case.command(5, defs.CMD_STOP, refused=True)
    case.r(reg.REG_REFUSED_COUNT, 1)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_CMD_REFUSED, 0x7FF07)

    # W1C and the event line
    case.w(reg.REG_INT_ENABLE, 0x7FF07)
    case.r(reg.REG_INT_ENABLE, 0x7FF07, 0x7FF07)
    case.w(reg.REG_INT_STATUS, 0)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_CMD_REFUSED, 0x7FF07)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_CMD_REFUSED)
    case.r(reg.REG_INT_STATUS, 0, 0x7FF07)
    case.w(reg.REG_INT_ENABLE, 0)
    case.check("irq", line=3, high=True, final=0)

    # Other RW registers and their fields
    case.w(reg.REG_EPOCH_START_LO, 0x89ABCDEF)
    case.r(reg.REG_EPOCH_START_LO, 0x89ABCDEF)
    case.w(reg.REG_EPOCH_PERIOD, 5000)
    case.r(reg.REG_EPOCH_PERIOD, 5000)
    case.w(reg.REG_PPS_PERIOD, 450000)
    case.r(reg.REG_PPS_PERIOD, 450000)
    case.w(case.cond_reg(2, reg.COND_CTRL), 0x1FF3)
    case.r(case.cond_reg(2, reg.COND_CTRL), 0x1FF3, reg.COND_CTRL_MASK)
    case.w(case.cond_reg(2, reg.COND_CTRL), 0)
    case.w(case.cond_reg(1, reg.COND_HIST_ADDR), 0x1F)
    case.r(case.cond_reg(1, reg.COND_HIST_ADDR), 0x1F, 0x1F)
    case.w(case.queue_reg(2, reg.Q_RING_BASE), 0x12345677)
    case.r(case.queue_reg(2, reg.Q_RING_BASE), 0x12345670)
    case.w(case.queue_reg(2, reg.Q_CTRL), 0x2)
    case.r(case.queue_reg(2, reg.Q_CTRL), 0, 0x3)
    # Ring registers refuse writes while enabled, and enabling copies READ_IDX to WRITE_IDX
    case.w(case.queue_reg(1, reg.Q_RING_BASE), 0x00080000)
    case.w(case.queue_reg(1, reg.Q_RING_SIZE), 0x1000)
    case.w(case.queue_reg(1, reg.Q_READ_IDX), 0x100)
    case.w(case.queue_reg(1, reg.Q_CTRL), 1)
    case.r(case.queue_reg(1, reg.Q_WRITE_IDX), 0x100)
    case.we(case.queue_reg(1, reg.Q_RING_BASE), 0x00090000)
    case.we(case.queue_reg(1, reg.Q_RING_SIZE), 0x2000)
    case.r(case.queue_reg(1, reg.Q_RING_BASE), 0x00080000)
    case.r(case.queue_reg(1, reg.Q_RING_SIZE), 0x1000)
    case.w(case.queue_reg(1, reg.Q_CTRL), 0)
    case.w(case.queue_reg(1, reg.Q_RING_BASE), 0x00090000)
    case.r(case.queue_reg(1, reg.Q_RING_BASE), 0x00090000)
    case.w(reg.REG_MCODE_ADDR, 0x3FF)
    case.r(reg.REG_MCODE_ADDR, 0x3FF, 0x3FF)
    case.w(reg.PROF_BASE + reg.PROF_STRIDE * 7 + 4 * 15, 0xDEADBEEF)
    case.r(reg.PROF_BASE + reg.PROF_STRIDE * 7 + 4 * 15, 0xDEADBEEF)

    # Counters from reset
    for addr in (reg.REG_STALE_COUNT, reg.REG_EPOCH_DROP_COUNT, reg.REG_LOCK_LOSS_COUNT, reg.REG_TMARK_COUNT):
        case.r(addr, 0)
    for k in range(4):
        case.r(case.cond_reg(k, reg.COND_MISS_COUNT), 0)
        case.r(case.cond_reg(k, reg.COND_DOUBLE_COUNT), 0)
        case.rv(case.cond_reg(k, reg.COND_STROBE))
    case.rv(reg.REG_CYCLE_LO)
    case.rv(reg.REG_SAMPLE_LO)
    case.wait(300)
    case.rv(reg.REG_CYCLE_LO)
    case.rv(reg.REG_SAMPLE_LO)

    case.check("host_log")
    case.check("strobe_regs", min_reads=4)
    case.check("time_reads")
