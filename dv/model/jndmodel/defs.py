"""Shared widths and record offsets, read from rtl/include/jnd_defs.vh."""

import os
import re

_HERE = os.path.dirname(os.path.abspath(__file__))
DEFS_PATH = os.path.normpath(os.path.join(_HERE, "..", "..", "..", "rtl", "include", "jnd_defs.vh"))

_LINE = re.compile(r"^\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")


def _to_python(expression):
    def sized(match):
        base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
        return str(int(match.group(3).replace("_", ""), base))

    return _SIZED.sub(sized, expression)


def load(path=DEFS_PATH):
    """Evaluate every localparam of the include file into a dict."""
    values = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0]
            match = _LINE.match(line)
            if not match:
                continue
            name, expression = match.groups()
            values[name] = int(eval(_to_python(expression), {"__builtins__": {}}, dict(values)))
    return values


D = load()
globals().update(D)

# Double-delta profile fields and loop state
TAPS_OUTER_EARLY_LSB = 12
TAPS_OUTER_LATE_LSB = 16
TAPS_DD_EN = 24
LADDER_DD_COUNT_LSB = 16
LADDER_CL_THR_LSB = 24
PROF_DD_K1 = 14
PROF_DD_K2 = 15
DN_MAX = 255
DBG_WORD_DD = 25

# Inputs. The model carries MAX_INPUTS of them, and a case's build has num_inputs (4 or 6,
# params.txt); NUM_INPUTS stays as the number the model carries, for older callers.
NUM_INPUTS = MAX_INPUTS
D["NUM_INPUTS"] = NUM_INPUTS
BUILD_INPUTS = (4, 6)
LOW_INPUTS = 4


def cfg_input(cfg):
    """Input select of a channel CFG word: bits 1 and 0, and bit 2 in CFG_INPUT_HI."""
    return ((cfg >> CFG_INPUT_LSB) & 3) | (((cfg >> CFG_INPUT_HI) & 1) << 2)


def cfg_input_bits(fe_input):
    """The CFG bits that select an input."""
    return ((fe_input & 3) << CFG_INPUT_LSB) | (((fe_input >> 2) & 1) << CFG_INPUT_HI)


def header_phase_lsb(fe_input):
    """LSB of an input's strobe phase in measurement header word 0."""
    if fe_input < LOW_INPUTS:
        return MEAS_HDR_PHASE_LO_LSB + SAMPLE_PHASE_W * fe_input
    return MEAS_HDR_PHASE_HI_LSB + SAMPLE_PHASE_W * (fe_input - LOW_INPUTS)
