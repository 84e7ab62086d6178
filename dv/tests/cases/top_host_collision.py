"""A write and a read offered in the same cycle: the read is served after the write and sees it."""

SAMPLES = 300


def build(case):
    reg = case.reg
    defs = case.defs
    for value in (0x11111111, 0xA5A55A5A, 0x00000000, 0xFFFFFFFF):
        case.wr(reg.REG_SCRATCH, value, reg.REG_SCRATCH, value)
    case.wr(reg.REG_INT_ENABLE, 0x7FF07, reg.REG_INT_ENABLE, 0x7FF07, reg.INT_MASK)
    case.wr(case.channel_reg(12, defs.CTX_CODE_RATE), 0x12345678, case.channel_reg(12, defs.CTX_CODE_RATE), 0x12345678)
    case.wr(reg.PROF_BASE + 4 * 3, 0xCAFEF00D, reg.PROF_BASE + 4 * 3, 0xCAFEF00D)
    case.wr(reg.REG_SCRATCH, 0x600DF00D, reg.REG_ID, reg.ID_VALUE)
    case.r(reg.REG_SCRATCH, 0x600DF00D)
    case.check("host_log")
