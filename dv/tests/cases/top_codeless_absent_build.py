"""The build without the codeless monitor: the tracking case of top_e5b_track, with the monitor's window unmapped.

CAPS must not report the monitor, every access to 0x0900 must answer SLVERR (reads with 0), a
monitor program written there must change nothing, and the tracking results must match the model.
"""

import top_e5b_track

SAMPLES = top_e5b_track.SAMPLES


def build(case):
    reg = case.reg
    case.build("no_codeless")
    # the monitor's program goes in before the tracking case, the way software that does not read
    # CAPS would write it
    for offset, value in ((reg.MON_AID, 0), (reg.MON_CHIP_RATIO, 0x0800), (reg.MON_CTRL, 0x0107)):
        case.we(case.monitor_reg(offset), value)
    top_e5b_track.build(case)
    case.r(reg.REG_CAPS, 0, 1 << reg.CAPS_CODELESS)
    for offset in (reg.MON_CTRL, reg.MON_AID, reg.MON_ALARM_MASK, reg.MON_STATUS, reg.MON_RECORD_COUNT,
                   reg.MON_BREAK_COUNT, 0x40, 0xFC):
        case.re(case.monitor_reg(offset))
    case.we(case.monitor_reg(reg.MON_PLL_K1), 0x1234)
    case.we(case.monitor_reg(reg.MON_STATUS), 1)
