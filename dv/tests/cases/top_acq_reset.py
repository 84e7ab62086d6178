"""A reset in mid-search: no record, every acquisition register cleared, and a clean search after it."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

LOG2N = 12
SIZE = 1 << LOG2N
CODE = e5b_code(0x0F0F, 0x1234)
CODE_LEN = 1023
PERIOD = 2048
DOPPLER_HZ = 4200.0
PUSH = 300
RESET_CYCLES = 13
SAMPLES = 20000


def satellite():
    return AcqSatellite(3, CODE, CODE_LEN, CODE_LEN / PERIOD, 1500, DOPPLER_HZ, amplitude=0.5)


def words():
    fine = acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=3, code_len=CODE_LEN, code=CODE,
                                 fine_start=fine, coarse_first=-1, coarse_step=1, coarse_count=4, zone=4,
                                 threshold=3 << 12)


def build(case):
    reg = case.reg
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    host.push()
    reset_at = PUSH + 40 + SIZE + 300
    case.wait(reset_at)
    host.read(regs.ACQ_STATUS, (defs.ACQ_STAGE_SEARCH << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY) | 1, 0x7F)
    # the new cycle 0 falls on front-end cycle 8 * reset_at + 3 + RESET_CYCLES, a whole sample
    case.wait(reset_at + 2)
    case.reset(RESET_CYCLES)

    case.comment("first access in cycle 0, and everything cleared")
    host.read(regs.ACQ_STATUS, 0)
    host.read(regs.ACQ_NEXT_SEQ, 0)
    host.read(regs.ACQ_DONE_COUNT, 0)
    host.read(regs.ACQ_REFUSED_COUNT, 0)
    host.read(regs.ACQ_TRANSFORM_COUNT, 0)
    host.read(regs.ACQ_CACHE, 0)
    for offset in (regs.ACQ_CFG, regs.ACQ_RATE, regs.ACQ_CODE_LEN, regs.ACQ_HO_CTRL):
        host.read(offset, 0)
    case.r(case.queue_reg(defs.Q_ACQ, reg.Q_WRITE_IDX), 0)

    case.comment("the same request again: a new transform and a new sequence")
    host = acqcase.setup(case)
    host.stage(request)
    case.wait(100)
    host.push()
    acqcase.await_record(case, 100 + 40 + acqcase.bound_samples(request) + 100)
    host.read(regs.ACQ_NEXT_SEQ, 1)
    host.read(regs.ACQ_DONE_COUNT, 1)
    host.read(regs.ACQ_TRANSFORM_COUNT, 1)

    case.check("host_log")
    case.check("case", module="top_acq_reset", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        before = acqcase.case_records(directory, segment=0)
        acqcase.require(not before, f"{len(before)} records before the reset, expected none")
        after = acqcase.case_records(directory, segment=1)
        acqcase.require(len(after) == 1, f"{len(after)} records after the reset, expected 1")
        fields, _, _ = after[0]
        acqcase.require(fields["sequence"] == 0 and fields["cached"] == 0,
                        f"sequence {fields['sequence']} cached {fields['cached']}, expected 0 and 0")
        release = [line.split() for line in open(Path(directory) / "host_log.txt") if line.startswith("RELEASE")]
        shift = int(release[0][2], 16) // 8
        lag = satellite().lag_at(fields["stamp"] + shift, acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request after the reset")
        return "no record from the cut search, and the new one found with a new transform"
    return acqcase.run_check(lib, run)
