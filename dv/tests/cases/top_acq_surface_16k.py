"""A search at N = 16,384 over three cells, its surface against NumPy's FFT."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

LOG2N = 14
SIZE = 1 << LOG2N
CODE = e5b_code(0x3001, 0x0777)
CODE_LEN = 2046
PERIOD = SIZE // 2
CELL_HZ = -1200.0
PUSH = 300
STAMP = PUSH + 3


def satellite():
    return AcqSatellite(1, CODE, CODE_LEN, CODE_LEN / PERIOD, STAMP + 5000.0, CELL_HZ + 2 * acqcase.SAMPLE_RATE / SIZE,
                        amplitude=0.3)


def words():
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=1, code_len=CODE_LEN, code=CODE,
                                 fine_start=acqcase.cell_of(CELL_HZ, SIZE, acqcase.RATE_ONE), coarse_first=0,
                                 coarse_step=1, coarse_count=3, zone=16, threshold=2 << 12)


SAMPLES = STAMP + acqcase.bound_samples(words()) + 600


def build(case):
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    acqcase.await_record(case, STAMP + acqcase.bound_samples(request) + 100)
    host.read(regs.ACQ_DONE_COUNT, 1)

    case.check("host_log")
    case.check("case", module="top_acq_surface_16k", function="check_found")
    case.check("model")


def check_found(directory, check, lib):
    def run():
        fields, _, _ = acqcase.case_records(directory)[0]
        lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 2, round(lag), what="request 0")
        return f"found in the last cell at lag {fields['lag']}"
    return acqcase.run_check(lib, run)
