"""A flush during a search empties the request FIFO at once, so four new pushes fit behind the search."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

ENGINES = 1
LOG2N = 12
SIZE = 1 << LOG2N
CODE = e5b_code(0x2A2A, 0x1551)
CODE_LEN = 1023
PERIOD = SIZE // 2
DOPPLER_HZ = 600.0
PUSH = 300
STAMP = PUSH + 3
FLUSHED = 3
SNAPSHOT = (defs.ACQ_STAGE_SNAPSHOT << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY)


def satellite():
    return AcqSatellite(0, CODE, CODE_LEN, CODE_LEN / PERIOD, 901, DOPPLER_HZ, amplitude=0.5)


def words(valid=True):
    first = 0 if valid else -SIZE
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=CODE,
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE), coarse_first=first,
                                 zone=4, threshold=2 << 12)


SAMPLES = STAMP + acqcase.bound_samples(words()) + 600


def build(case):
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)

    case.comment("a search and three requests behind it, which the flush removes")
    host.stage(words())
    case.wait(PUSH)
    for _ in range(1 + FLUSHED):
        host.push()
    host.read(regs.ACQ_STATUS, SNAPSHOT | FLUSHED)
    host.ctrl(flush=True)
    host.read(regs.ACQ_STATUS, SNAPSHOT)

    case.comment("the FIFO is empty, so four pushes fit and the fifth is refused")
    host.stage(words(valid=False))
    for _ in range(defs.ACQ_FIFO_DEPTH):
        host.push()
    host.push(refused=True)
    host.read(regs.ACQ_STATUS, SNAPSHOT | defs.ACQ_FIFO_DEPTH)
    host.read(regs.ACQ_REFUSED_COUNT, 1)
    total = 1 + FLUSHED + defs.ACQ_FIFO_DEPTH
    host.read(regs.ACQ_NEXT_SEQ, total)

    acqcase.await_record(case, STAMP + acqcase.bound_samples(words()) + 100)
    acqcase.poll(case, case.queue_reg(defs.Q_ACQ, case.reg.Q_WRITE_IDX), total * defs.ACQ_WORDS * 8, 0xFFFFFFFF,
                 STAMP + acqcase.bound_samples(words()) + 200)
    host.read(regs.ACQ_DONE_COUNT, total)

    case.check("host_log")
    case.check("case", module="top_acq_flush_waiting", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        seen = [(f["sequence"], f["status"], f["stamp"] != 0) for f, _, _ in records]
        expected = ([(0, defs.ACQ_FOUND, True)] + [(1 + k, defs.ACQ_ABORTED, False) for k in range(FLUSHED)]
                    + [(1 + FLUSHED + k, defs.ACQ_INVALID, False) for k in range(defs.ACQ_FIFO_DEPTH)])
        acqcase.require(seen == expected, f"(sequence, status, stamped) {seen}, expected {expected}")
        fields, _, _ = records[0]
        lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request 0")
        return "the search found, three flushed after it, and the four later pushes invalid in order"
    return acqcase.run_check(lib, run)
