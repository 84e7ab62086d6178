"""Acquisition records wait while a measurement set is written, under write latency and stalls."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import defs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

ENGINES = 1
LOG2N = 12
CODE = e5b_code(0x05A5, 0x2B1C)
MEAS_BASE = 0x0001_0000
MEAS_SIZE = 0x0000_4000
SET_BYTES = 8 * 260
RECORD_BYTES = defs.ACQ_WORDS * 8
RECORDS = 8
EPOCH_START = 1000
EPOCH_PERIOD = 4096
# The measurement queue is enabled first in phase 0 and last in phase 1, with a reset between
PHASES = 2
PHASE_END = EPOCH_START + 700
SAMPLES = PHASES * (PHASE_END + 100)


def invalid_request():
    # a coarse range outside the bins gives its record at once, without a search
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=1023, code=CODE,
                                 coarse_first=-(1 << LOG2N), fine_count=1, coarse_count=1)


def build(case):
    reg = case.reg
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.params.update(axi_latency=200, axi_aw_stall=30, axi_w_stall=30, axi_b_stall=30)
    host = acqcase.AcqHost(case)
    meas = lambda offset: case.queue_reg(0, offset)  # noqa: E731
    acq = lambda offset: case.queue_reg(defs.Q_ACQ, offset)  # noqa: E731

    for phase in range(PHASES):
        if phase:
            case.wait(PHASE_END)
            case.reset(16)
        case.comment(f"phase {phase}: records and a set collect with both queues stopped")
        for queue, base, size in ((meas, MEAS_BASE, MEAS_SIZE), (acq, acqcase.ACQ_RING_BASE, acqcase.ACQ_RING_SIZE)):
            case.w(queue(reg.Q_RING_BASE), base)
            case.w(queue(reg.Q_RING_SIZE), size)
            case.w(queue(reg.Q_READ_IDX), 0)
        case.epochs(EPOCH_START, EPOCH_PERIOD)
        host.stage(invalid_request())
        case.wait(EPOCH_START - 800)
        for _ in range(RECORDS):
            host.push()
        case.wait(EPOCH_START + 100)
        case.r(acq(reg.Q_WRITE_IDX), 0)
        case.r(meas(reg.Q_WRITE_IDX), 0)
        for queue in ((meas, acq) if phase == 0 else (acq, meas)):
            case.w(queue(reg.Q_CTRL), 1)
        acqcase.poll(case, meas(reg.Q_WRITE_IDX), SET_BYTES, 0xFFFFFFFF, PHASE_END - 100)
        acqcase.poll(case, acq(reg.Q_WRITE_IDX), RECORDS * RECORD_BYTES, 0xFFFFFFFF, PHASE_END)
        case.r(acq(reg.Q_DROP_COUNT), 0)
        case.r(reg.REG_EPOCH_DROP_COUNT, 0)

    case.check("host_log")
    case.check("meas_sets", ring_base=MEAS_BASE, ring_size=MEAS_SIZE,
               groups=[dict(segment=phase, count=1, start=EPOCH_START, period=EPOCH_PERIOD,
                            idle_channels=list(range(64))) for phase in range(PHASES)])
    case.check("case", module="top_acq_queue_priority", function="check_order")
    case.check("model")


def check_order(directory, check, lib):
    """No acquisition burst starts between the first and the last burst of a measurement set."""
    def run():
        bursts = lib.bursts(directory)
        acq_end = acqcase.ACQ_RING_BASE + acqcase.ACQ_RING_SIZE
        summary = []
        for phase in range(PHASES):
            window = [b for b in bursts if b["segment"] == phase]
            meas = [b["aw_cycle"] for b in window if MEAS_BASE <= b["addr"] < MEAS_BASE + MEAS_SIZE]
            acq = [b["aw_cycle"] for b in window if acqcase.ACQ_RING_BASE <= b["addr"] < acq_end]
            acqcase.require(meas and len(acq) == RECORDS, f"phase {phase}: {len(meas)} measurement and {len(acq)} "
                                                          f"acquisition bursts, expected a set and {RECORDS}")
            first, last = min(meas), max(meas)
            between = [cycle for cycle in acq if first < cycle < last]
            acqcase.require(not between, f"phase {phase}: acquisition bursts started in cycles {between}, between "
                                         f"the set's first burst ({first}) and its last ({last})")
            before = sum(1 for cycle in acq if cycle < first)
            after = sum(1 for cycle in acq if cycle > last)
            # the acquisition queue must have had records waiting through the set, or the case shows nothing
            acqcase.require(after > 0, f"phase {phase}: no acquisition record was left after the set")
            summary.append(f"phase {phase}: {before} records before the set's {len(meas)} bursts, {after} after")
        return "; ".join(summary)
    return acqcase.run_check(lib, run)
