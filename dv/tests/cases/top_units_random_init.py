"""Smoke test from a random initial state with every unit enabled: blanker, notch, acquisition, codeless monitor and tracking.

The block starts with every flop and memory random. After reset the host sets up each unit as in
top_units_reset, and the measurement records, monitor records, the acquisition record and every
dump must match the model.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from top_units_reset import SYMBOL_BASE, SYMBOL_SIZE, acq_request, acq_satellite, bursts, program, stimulus  # noqa: E402

PUSH = 1000
SAMPLES = 11500


def build(case):
    reg = case.reg
    case.sim_options["two_state"] = 29
    stimulus(case)
    case.add_interference(0, bursts(case.fe_periods, [2500, 6000], 7))
    host = program(case, 0, 400, PUSH, 3000)
    acqcase.await_record(case, PUSH + 40 + acqcase.bound_samples(acq_request()) + 100)
    host.read(reg.ACQ_DONE_COUNT, 1)
    host.read(reg.ACQ_NEXT_SEQ, 1)
    case.wait(SAMPLES - 300)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    for offset in (reg.BLANK_COUNT, reg.BLANK_FLOOR, reg.BLANK_DUTY_SEQ):
        case.rv(case.blanker_reg(0, offset))
    for offset in (reg.NOTCH0_FREQ, reg.NOTCH1_FREQ):
        case.rv(case.notch_reg(1, offset))
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("dumps", min_dumps=20, min_blanked=500)
    case.check("model")
    case.check("case", module="top_units_random_init", function="check_units", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)


def check_units(directory, check, lib):
    """Each unit did its work: monitor records written, the satellite found, bursts blanked."""
    def run():
        records = lib.monitor_records(directory, check["ring_base"], check["ring_size"])
        acqcase.require(len(records) >= 10, f"{len(records)} monitor records, expected at least 10")
        found = acqcase.case_records(directory)
        acqcase.require(len(found) == 1, f"{len(found)} acquisition records, expected 1")
        fields = found[0][0]
        lag = acq_satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request")
        return f"{len(records)} monitor records, the satellite found at lag {fields['lag']}"
    return acqcase.run_check(lib, run)
