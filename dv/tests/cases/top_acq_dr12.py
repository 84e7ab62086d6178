"""A memory-code RAM write between two requests for the same code forces a new transform (DR-12)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B, gold_code  # noqa: E402

LOG2N = 12
SIZE = 1 << LOG2N
CODE_LEN = 1023
PERIOD = SIZE // 2
BASE = 100
CODE_A = gold_code(E5B_TAPS_A, 0x1A2B, E5B_TAPS_B, 0x0C0D, E5B_STAGES, CODE_LEN)
CODE_B = gold_code(E5B_TAPS_A, 0x2468, E5B_TAPS_B, 0x1357, E5B_STAGES, CODE_LEN)
DOPPLER_HZ = 2500.0
PUSH = 300


def satellites():
    rate = CODE_LEN / PERIOD
    return {"A": AcqSatellite(0, None, CODE_LEN, rate, 811, DOPPLER_HZ, amplitude=0.5, data_chips=CODE_A),
            "B": AcqSatellite(0, None, CODE_LEN, rate, 1645, DOPPLER_HZ, amplitude=0.5, phase=2.0,
                              data_chips=CODE_B)}


def words():
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, memory=True, code_len=CODE_LEN,
                                 code=(BASE, 0, 0, 0, 0, 0), fine_start=acqcase.cell_of(DOPPLER_HZ, SIZE,
                                                                                        acqcase.RATE_ONE),
                                 zone=8, threshold=2 << 12)


SAMPLES = PUSH + 4 * (acqcase.bound_samples(words()) + 100) + 600


def build(case):
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    for sat in satellites().values():
        sat.render(case)
    host = acqcase.setup(case)
    case.memory_code(BASE, CODE_A)
    request = words()
    span = acqcase.bound_samples(request) + 100
    host.stage(request)

    case.comment("code A in the RAM: a transform, kept in region 0")
    case.wait(PUSH)
    host.push()
    acqcase.await_record(case, PUSH + 3 + span)
    host.read(regs.ACQ_TRANSFORM_COUNT, 1)
    host.read(regs.ACQ_CACHE, 0x0101, 0x1FFFF)

    case.comment("code B written over it: the entry goes, and the same request transforms again")
    case.memory_code(BASE, CODE_B)
    host.read(regs.ACQ_CACHE, 0, 0x1FFFF)
    host.push()
    host.push()
    acqcase.await_record(case, PUSH + 2 * span)
    acqcase.await_record(case, PUSH + 3 * span)
    host.read(regs.ACQ_DONE_COUNT, 3)
    host.read(regs.ACQ_TRANSFORM_COUNT, 2)
    host.read(regs.ACQ_CACHE, 0x0202, 0x1FFFF)

    case.comment("an emptied cache transforms again")
    host.ctrl(clear=True)
    host.read(regs.ACQ_CACHE, 0, 0x1FFFF)
    host.push()
    acqcase.await_record(case, PUSH + 4 * span)
    host.read(regs.ACQ_TRANSFORM_COUNT, 3)

    case.check("host_log")
    case.check("case", module="top_acq_dr12", function="check_dr12")
    case.check("model")


def check_dr12(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 4, f"{len(records)} records, expected 4")
        sats = satellites()
        for seq, (name, cached) in enumerate((("A", 0), ("B", 0), ("B", 1), ("B", 0))):
            fields, _, _ = records[seq]
            lag = sats[name].lag_at(fields["stamp"], acqcase.RATE_ONE)
            acqcase.expect_found(fields, 0, 0, round(lag), what=f"request {seq} (code {name})")
            acqcase.require(fields["cached"] == cached, f"request {seq}: cached bit {fields['cached']}, expected {cached}")
        return "code A, then code B after the rewrite with a new transform, a cache hit, and a transform after the clear"
    return acqcase.run_check(lib, run)
