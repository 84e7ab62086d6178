"""The winning cell is the first one searched, and its second peak comes from its rerun (DR-10)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

LOG2N = 13
SIZE = 1 << LOG2N
CODE = e5b_code(0x2C3D, 0x0E1F)
CODE_LEN = 1023
PERIOD = SIZE // 2
CELL_HZ = 700.0
# A weaker copy of the same code sits in the last cell, far from the winner's lag
COPY_BINS = 6
COPY_HZ = CELL_HZ + COPY_BINS / SIZE * acqcase.SAMPLE_RATE
PUSH = 300
STAMP = PUSH + 3


def satellites():
    rate = CODE_LEN / PERIOD
    return (AcqSatellite(2, CODE, CODE_LEN, rate, STAMP + 1000, CELL_HZ, amplitude=0.5),
            AcqSatellite(2, CODE, CODE_LEN, rate, STAMP + 3000, COPY_HZ, amplitude=0.35, phase=1.3))


def words():
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=2, code_len=CODE_LEN, code=CODE,
                                 fine_start=acqcase.cell_of(CELL_HZ, SIZE, acqcase.RATE_ONE), coarse_first=0,
                                 coarse_step=2, coarse_count=COPY_BINS // 2 + 1, zone=8, threshold=2 << 12)


SAMPLES = STAMP + acqcase.bound_samples(words()) + 600


def build(case):
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    for sat in satellites():
        sat.render(case)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    acqcase.await_record(case, STAMP + acqcase.bound_samples(request) + 100)
    host.read(regs.ACQ_DONE_COUNT, 1)

    case.check("host_log")
    case.check("case", module="top_acq_dr10", function="check_dr10")
    case.check("model")


def check_dr10(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 1, f"{len(records)} records, expected 1")
        fields, _, _ = records[0]
        main, copy = satellites()
        acqcase.expect_found(fields, 0, 0, round(main.lag_at(fields["stamp"], acqcase.RATE_ONE)), what="request 0")
        result = acqcase.model_replay(directory).pushed[0].result
        last = result.cell_peaks[-1]
        acqcase.require(result.cell == 0 and len(result.cell_peaks) == COPY_BINS // 2 + 1,
                        "the model's winner is not the first of several cells")
        # A second peak taken from the last cell would be the copy's peak, far above the winner's own
        acqcase.require(last > 2 * result.second, f"the last cell's peak {last:.4g} is not 3 dB over the "
                                                  f"winner's second peak {result.second:.4g}, so the case cannot tell")
        seen = fields["second"] << fields["value shift"]
        return (f"second peak {seen} against the model's {result.second:.6g} in the winning cell and "
                f"{last:.6g} in the last cell")
    return acqcase.run_check(lib, run)
