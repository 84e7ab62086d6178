"""The largest snapshot and segment count (63 segments at N = 4,096), and the segment limits of every size."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, acq, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

ENGINES = 1
LOG2N = 12
SIZE = 1 << LOG2N
SEGMENTS = 63
CODE = e5b_code(0x1C1C, 0x0A0B)
CODE_LEN = 1023
PERIOD = SIZE // 2
DOPPLER_HZ = 2700.0
# Strong enough that the sum over 63 segments passes 2^32, so the record needs a value shift
AMPLITUDE = 2.5
PUSH = 300
STAMP = PUSH + 3
# Largest accepted segment count and the first refused one at N = 8,192 to 32,768
LIMITS = {13: 31, 14: 15, 15: 7}


def satellite():
    return AcqSatellite(1, CODE, CODE_LEN, CODE_LEN / PERIOD, 2222, DOPPLER_HZ, amplitude=AMPLITUDE, phase=0.3)


def words(log2n=LOG2N, segments=SEGMENTS):
    return acqcase.request_words(log2n=log2n, segments=segments, quant=0, input=1, code_len=CODE_LEN, code=CODE,
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE), zone=6,
                                 threshold=2 << 12)


SAMPLES = STAMP + acqcase.bound_samples(words()) + 600


def build(case):
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    request = words()
    points = acq.Request(request).points
    assert points == defs.ACQ_SNAP_POINTS, f"the request takes {points} points, not the whole snapshot"

    case.comment("the whole snapshot, then the limits of the larger sizes, queued behind it")
    host.stage(request)
    case.wait(PUSH)
    host.push()
    for log2n, most in LIMITS.items():
        host.stage(words(log2n, most + 1))
        host.push(refused=True)
        host.stage(words(log2n, most))
        host.push()
    host.read(regs.ACQ_REFUSED_COUNT, len(LIMITS))
    host.read(regs.ACQ_NEXT_SEQ, 1 + len(LIMITS))
    host.read(regs.ACQ_STATUS, (defs.ACQ_STAGE_SNAPSHOT << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY)
              | len(LIMITS))
    # they are not searched: the flush gives each a record after the search's own
    host.ctrl(flush=True)
    end = STAMP + acqcase.bound_samples(request) + 100
    acqcase.await_record(case, end)
    acqcase.poll(case, case.queue_reg(defs.Q_ACQ, case.reg.Q_WRITE_IDX), (1 + len(LIMITS)) * defs.ACQ_WORDS * 8,
                 0xFFFFFFFF, end)
    host.read(regs.ACQ_DONE_COUNT, 1 + len(LIMITS))
    host.read(regs.ACQ_STATUS, 0, 0x7F)

    case.check("host_log")
    case.check("case", module="top_acq_max_segments", function="check_search")
    case.check("model")


def check_search(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        seen = [(f["sequence"], f["status"], f["LOG2N"], f["segments"]) for f, _, _ in records]
        expected = [(0, defs.ACQ_FOUND, LOG2N, SEGMENTS)] + [(index + 1, defs.ACQ_ABORTED, log2n, most)
                                                            for index, (log2n, most) in enumerate(LIMITS.items())]
        acqcase.require(seen == expected, f"(sequence, status, LOG2N, SEGMENTS) {seen}, expected {expected}")
        for fields, _, _ in records[1:]:
            acqcase.require(fields["stamp"] == 0, f"flushed request {fields['sequence']} has stamp {fields['stamp']}")

        fields, _, written = records[0]
        lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request 0")
        model = acqcase.model_replay(directory).pushed[0].result
        acqcase.require(model is not None and model.peak >= 2 ** 32,
                        "the model's peak is below 2^32, so the case does not need a value shift")
        acqcase.require(fields["value shift"] > 0, f"value shift {fields['value shift']} for a peak of "
                                                   f"{model.peak:.4g} in the model")
        cycles, bound = acqcase.search_cycles(fields, written, words())
        acqcase.print_figure("acq_search_cycles_63", cycles, f"N = {SIZE}, 1 cell, {SEGMENTS} segments, snapshot "
                                                             f"end to the record's write, bound {bound}")
        acqcase.require(cycles <= bound + acqcase.RECORD_SLACK_CYCLES,
                        f"search took {cycles} cycles, the bound is {bound}")
        return (f"found at lag {fields['lag']} with value shift {fields['value shift']} (model peak "
                f"{model.peak:.4g}), {cycles} cycles against {bound}, three limits refused and three flushed")
    return acqcase.run_check(lib, run)
