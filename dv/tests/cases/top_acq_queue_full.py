"""A full result FIFO drops records, and a full request FIFO refuses the push."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

SAMPLES = 3000
LOG2N = 12
CODE = e5b_code(0x05A5, 0x2B1C)
RECORD_BYTES = defs.ACQ_WORDS * 8
RECORD_FIFO = 8
EARLY = 10


def words(valid):
    first = 0 if valid else -(1 << LOG2N)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=1023, code=CODE, coarse_first=first,
                                 fine_count=1, coarse_count=1)


def build(case):
    reg = case.reg
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    host = acqcase.AcqHost(case)
    queue = lambda offset: case.queue_reg(defs.Q_ACQ, offset)  # noqa: E731
    case.w(reg.REG_INT_ENABLE, (1 << reg.INT_ACQ) | (1 << reg.INT_QUEUE_FULL))
    case.w(queue(reg.Q_RING_BASE), acqcase.ACQ_RING_BASE)
    case.w(queue(reg.Q_RING_SIZE), acqcase.ACQ_RING_SIZE)

    case.comment("ten records with the queue disabled: eight wait in its FIFO, two are dropped")
    host.stage(words(False))
    for index in range(EARLY):
        case.wait(100 + 10 * index)
        host.push()
    case.wait(300)
    case.r(queue(reg.Q_DROP_COUNT), EARLY - RECORD_FIFO)
    case.r(queue(reg.Q_WRITE_IDX), 0)
    host.read(regs.ACQ_DONE_COUNT, EARLY)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_QUEUE_FULL, (1 << reg.INT_QUEUE_FULL) | (1 << reg.INT_ACQ))
    case.w(queue(reg.Q_READ_IDX), 0)
    case.w(queue(reg.Q_CTRL), 1)
    case.wait(400)
    case.r(queue(reg.Q_WRITE_IDX), RECORD_FIFO * RECORD_BYTES)
    case.w(reg.REG_INT_STATUS, (1 << reg.INT_QUEUE_FULL) | (1 << reg.INT_ACQ))

    case.comment("a search in its snapshot and four requests waiting: the fifth push is refused")
    host.stage(words(True))
    host.push()
    host.stage(words(False))
    for _ in range(defs.ACQ_FIFO_DEPTH):
        host.push()
    host.push(refused=True)
    host.read(regs.ACQ_STATUS, (EARLY << regs.ASTAT_SEQ_LSB) | (defs.ACQ_STAGE_SNAPSHOT << regs.ASTAT_STAGE_LSB)
              | (1 << regs.ASTAT_BUSY) | defs.ACQ_FIFO_DEPTH)
    host.read(regs.ACQ_REFUSED_COUNT, 1)
    host.read(regs.ACQ_NEXT_SEQ, EARLY + 1 + defs.ACQ_FIFO_DEPTH)
    host.ctrl(abort=True)
    # the aborted record is due within 3N + 200 cycles, and the waiting ones follow
    case.wait(600 + (3 * (1 << LOG2N) + 200) // 8 + 100)
    total = RECORD_FIFO + 1 + defs.ACQ_FIFO_DEPTH
    case.r(queue(reg.Q_WRITE_IDX), total * RECORD_BYTES)
    case.r(queue(reg.Q_DROP_COUNT), EARLY - RECORD_FIFO)
    host.read(regs.ACQ_DONE_COUNT, EARLY + 1 + defs.ACQ_FIFO_DEPTH)
    host.read(regs.ACQ_STATUS, 0, 0x7F)

    case.check("host_log")
    case.check("case", module="top_acq_queue_full", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        sequence = [fields["sequence"] for fields, _, _ in records]
        expected = list(range(RECORD_FIFO)) + list(range(EARLY, EARLY + 1 + defs.ACQ_FIFO_DEPTH))
        acqcase.require(sequence == expected, f"records {sequence}, expected {expected} (8 and 9 dropped)")
        statuses = [fields["status"] for fields, _, _ in records]
        acqcase.require(statuses[RECORD_FIFO] == defs.ACQ_ABORTED, "the search in progress was not aborted")
        acqcase.require(all(s == defs.ACQ_INVALID for i, s in enumerate(statuses) if i != RECORD_FIFO),
                        f"statuses {statuses}")
        return f"{len(records)} records in order, two dropped"
    return acqcase.run_check(lib, run)
