"""CAPS of the default build names every unit: notch, codeless monitor, acquisition, blanker, loop and DMA."""

SAMPLES = 100


def build(case):
    reg = case.reg
    units = ((1 << reg.CAPS_NOTCH) | (1 << reg.CAPS_CODELESS) | (1 << reg.CAPS_ACQ) | (1 << reg.CAPS_BLANKER)
             | (1 << reg.CAPS_LOOP) | (1 << reg.CAPS_DMA))
    case.r(reg.REG_CAPS, units, units)
    case.check("host_log")
