"""An abort in mid-search, an abort with a flush during the next snapshot, and a search after both."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

LOG2N = 12
SIZE = 1 << LOG2N
CODE = e5b_code(0x1357, 0x0246)
CODE_LEN = 1023
PERIOD = 2048
DOPPLER_HZ = -3000.0
PUSH = 300
ABORT_INTO_SEARCH = 300
ABORT_RECORD_SAMPLES = (3 * SIZE + 200) // 8 + 2
SAMPLES = 26000


def satellite():
    return AcqSatellite(1, CODE, CODE_LEN, CODE_LEN / PERIOD, 977, DOPPLER_HZ, amplitude=0.5)


def words():
    fine = acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=1, code_len=CODE_LEN, code=CODE,
                                 fine_start=fine, coarse_first=-2, coarse_step=1, coarse_count=4, zone=4,
                                 threshold=3 << 12)


def build(case):
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    host.push()
    host.push()

    case.comment("abort the first search; the second request starts")
    stamp_latest = PUSH + 40
    abort = stamp_latest + SIZE + ABORT_INTO_SEARCH
    case.wait(abort)
    host.read(regs.ACQ_STATUS, (defs.ACQ_STAGE_SEARCH << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY) | 2, 0x7F)
    host.ctrl(abort=True)
    acqcase.await_record(case, abort + ABORT_RECORD_SAMPLES + 50)

    case.comment("abort the second in its snapshot and flush the third")
    second = abort + ABORT_RECORD_SAMPLES + 300
    case.wait(second)
    host.read(regs.ACQ_STATUS, (1 << regs.ASTAT_SEQ_LSB) | (defs.ACQ_STAGE_SNAPSHOT << regs.ASTAT_STAGE_LSB)
              | (1 << regs.ASTAT_BUSY) | 1)
    host.ctrl(abort=True, flush=True)
    case.wait(second + ABORT_RECORD_SAMPLES + 50)
    host.read(regs.ACQ_STATUS, 0, 0x7F)
    host.read(regs.ACQ_DONE_COUNT, 3)
    case.r(case.queue_reg(defs.Q_ACQ, case.reg.Q_WRITE_IDX), 3 * defs.ACQ_WORDS * 8)
    case.w(case.reg.REG_INT_STATUS, 1 << case.reg.INT_ACQ)

    case.comment("an abort with nothing in progress does nothing, and a new request completes")
    host.ctrl(abort=True)
    host.push()
    last = second + ABORT_RECORD_SAMPLES + 100
    acqcase.await_record(case, last + acqcase.bound_samples(request) + 100)
    host.read(regs.ACQ_DONE_COUNT, 4)
    host.read(regs.ACQ_NEXT_SEQ, 4)
    host.read(regs.ACQ_STATUS, 3 << regs.ASTAT_SEQ_LSB)

    case.check("host_log")
    case.check("case", module="top_acq_abort", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        statuses = [(f["sequence"], f["status"], f["stamp"] != 0) for f, _, _ in records]
        expected = [(0, defs.ACQ_ABORTED, True), (1, defs.ACQ_ABORTED, True), (2, defs.ACQ_ABORTED, False),
                    (3, defs.ACQ_FOUND, True)]
        acqcase.require(statuses == expected, f"(sequence, status, stamped) {statuses}, expected {expected}")
        fields, _, _ = records[3]
        lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request 3")
        return "two aborted, one flushed, and the next found"
    return acqcase.run_check(lib, run)
