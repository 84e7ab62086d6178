"""An error response on an acquisition record halts queue 2, records wait in its FIFO, and the clear rewrites the record."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

SAMPLES = 1100
LOG2N = 12
CODE = e5b_code(0x05A5, 0x2B1C)
RECORD_BYTES = defs.ACQ_WORDS * 8
REQUESTS = 6
# Only queue 2 writes, so beat 9 lies in the third record
ERROR_BEAT = 9
FAILED = 2


def invalid_request():
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=1023, code=CODE,
                                 coarse_first=-(1 << LOG2N), fine_count=1, coarse_count=1)


def build(case):
    reg = case.reg
    case.params.update(axi_latency=40, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20, axi_error_at=[ERROR_BEAT])
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    host = acqcase.AcqHost(case)
    queue = lambda offset: case.queue_reg(defs.Q_ACQ, offset)  # noqa: E731
    case.w(reg.REG_INT_ENABLE, (1 << reg.INT_ACQ) | (1 << reg.INT_AXI_ERROR))
    host.ring()

    host.stage(invalid_request())
    for index in range(REQUESTS):
        case.wait(100 + 20 * index)
        host.push()

    # Halted on the third record, the rest wait in the FIFO
    case.wait(500)
    case.r(queue(reg.Q_STATUS), (1 << reg.QSTAT_HALTED) | (defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB), 0x7)
    case.r(queue(reg.Q_WRITE_IDX), FAILED * RECORD_BYTES)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_AXI_ERROR, 1 << reg.INT_AXI_ERROR)
    host.read(regs.ACQ_DONE_COUNT, REQUESTS)
    case.r(queue(reg.Q_DROP_COUNT), 0)

    case.w(queue(reg.Q_CTRL), 0x3)
    case.wait(800)
    case.r(queue(reg.Q_STATUS), defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB, 0x7)
    case.r(queue(reg.Q_WRITE_IDX), REQUESTS * RECORD_BYTES)
    case.r(queue(reg.Q_DROP_COUNT), 0)

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("irq", line=2, high=True)
    case.check("case", module="top_dma_error_acq", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        sequence = [fields["sequence"] for fields, _, _ in records]
        acqcase.require(sequence == list(range(REQUESTS)), f"records {sequence}, expected 0 to {REQUESTS - 1}")
        statuses = [fields["status"] for fields, _, _ in records]
        acqcase.require(all(s == defs.ACQ_INVALID for s in statuses), f"statuses {statuses}")
        ring = [b for b in lib.bursts(directory)
                if acqcase.ACQ_RING_BASE <= b["addr"] < acqcase.ACQ_RING_BASE + acqcase.ACQ_RING_SIZE]
        failed = [b for b in ring if b["resp"] != 0]
        acqcase.require(len(failed) == 1, f"{len(failed)} bursts answered with an error, expected one")
        offset = failed[0]["addr"] - acqcase.ACQ_RING_BASE
        acqcase.require(offset // RECORD_BYTES == FAILED, f"the error hit ring offset {offset:#x}, not record {FAILED}")
        rewrites = [b for b in ring if b["resp"] == 0 and b["addr"] - acqcase.ACQ_RING_BASE == FAILED * RECORD_BYTES]
        acqcase.require(rewrites and rewrites[0]["aw_cycle"] > failed[0]["b_cycle"],
                        "the failed record was not written again after the error")
        return f"{len(records)} records in order, record {FAILED} written again after the error"
    return acqcase.run_check(lib, run)
