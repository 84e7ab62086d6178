"""top_e5b_track on the build without notches, whose CAPS, notch registers and FE_DELAY are checked as well."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from top_e5b_track import SAMPLES, build as build_tracking  # noqa: E402, F401

NOTCH_OFFSETS = (0x00, 0x04, 0x08, 0x0C)


def check_build(case):
    reg = case.reg
    d = case.defs
    units = (1 << reg.CAPS_NOTCH) | (1 << reg.CAPS_BLANKER)
    case.r(reg.REG_CAPS, 1 << reg.CAPS_BLANKER, units)
    delay = (d.FE_DELAY << reg.FED_FE_DELAY_LSB) | (d.UPDATE_DELAY << reg.FED_UPDATE_DELAY_LSB) \
        | (d.START_LEAD << reg.FED_START_LEAD_LSB)
    case.r(reg.REG_FE_DELAY, delay)
    for fe_input in range(4):
        for offset in NOTCH_OFFSETS:
            case.re(case.notch_reg(fe_input, offset))
        case.we(case.notch_reg(fe_input, reg.NOTCH0_CTRL), 1)


def build(case):
    case.sim_options["build"] = "no_notch"
    build_tracking(case)
    check_build(case)
