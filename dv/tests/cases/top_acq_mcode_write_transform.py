"""Memory-code RAM writes during a code transform and during a search that hit the cache."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B, gold_code  # noqa: E402

ENGINES = 1
LOG2N = 12
SIZE = 1 << LOG2N
CODE_LEN = 1023
PERIOD = SIZE // 2
BASE = 200
CODE = gold_code(E5B_TAPS_A, 0x0B1D, E5B_TAPS_B, 0x1E2F, E5B_STAGES, CODE_LEN)
# A word far from the code, so the writes change nothing that the searches read
SPARE_WORD = 700
DOPPLER_HZ = -3300.0
PUSH = 300
# The transform runs in the first part of the 4,096-sample snapshot
WRITE_BY = 1000
TRANSFORM = 1 << regs.ACACHE_TRANSFORM
CACHE_MASK = (1 << (regs.ACACHE_TRANSFORM + 1)) - 1
SNAPSHOT = (defs.ACQ_STAGE_SNAPSHOT << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY)
SNAPSHOT_MASK = (7 << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY)


def satellite():
    return AcqSatellite(2, None, CODE_LEN, CODE_LEN / PERIOD, 1777, DOPPLER_HZ, amplitude=0.5, phase=0.7,
                        data_chips=CODE)


def words():
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=2, memory=True, code_len=CODE_LEN,
                                 code=(BASE, 0, 0, 0, 0, 0),
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE), zone=8,
                                 threshold=2 << 12)


SPAN = acqcase.bound_samples(words()) + 100
SAMPLES = PUSH + 4 * SPAN + 600


def spare_write(case, value):
    case.w(case.reg.REG_MCODE_ADDR, SPARE_WORD)
    case.w(case.reg.REG_MCODE_DATA_HI, value >> 32)
    case.w(case.reg.REG_MCODE_DATA_LO, value & 0xFFFFFFFF)


def build(case):
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    case.memory_code(BASE, CODE)
    host.stage(words())

    case.comment("a write while the first request's transform runs: the entry is not kept")
    case.wait(PUSH)
    host.push()
    acqcase.poll(case, acqcase.window(regs.ACQ_CACHE), TRANSFORM, TRANSFORM, PUSH + WRITE_BY)
    host.read(regs.ACQ_CACHE)
    spare_write(case, 0x0123_4567_89AB_CDEF)
    host.read(regs.ACQ_CACHE)
    acqcase.await_record(case, PUSH + SPAN)
    host.read(regs.ACQ_TRANSFORM_COUNT, 1)
    host.read(regs.ACQ_CACHE, 0, CACHE_MASK)

    case.comment("the same request transforms again, and this entry is kept")
    host.push()
    acqcase.await_record(case, PUSH + 2 * SPAN)
    host.read(regs.ACQ_TRANSFORM_COUNT, 2)
    host.read(regs.ACQ_CACHE)

    case.comment("a write during the snapshot of a request that hit: its search keeps the transform, the entry goes")
    host.push()
    acqcase.poll(case, acqcase.window(regs.ACQ_STATUS), SNAPSHOT, SNAPSHOT_MASK, PUSH + 2 * SPAN + WRITE_BY)
    spare_write(case, 0x7654_3210_FEDC_BA98)
    acqcase.await_record(case, PUSH + 3 * SPAN)
    host.read(regs.ACQ_TRANSFORM_COUNT, 2)
    host.read(regs.ACQ_CACHE, 0, CACHE_MASK)

    case.comment("so the next one transforms again")
    host.push()
    acqcase.await_record(case, PUSH + 4 * SPAN)
    host.read(regs.ACQ_TRANSFORM_COUNT, 3)
    host.read(regs.ACQ_DONE_COUNT, 4)

    case.check("host_log")
    case.check("case", module="top_acq_mcode_write_transform", function="check_cache")
    case.check("model")


def check_cache(directory, check, lib):
    def run():
        log = lib.host_log(directory)
        cache = [e["data"] for e in log if e["command"] == "RV" and e["addr"] == acqcase.window(regs.ACQ_CACHE)]
        acqcase.require(len(cache) == 3, f"{len(cache)} unchecked ACQ_CACHE reads, expected 3")
        before, after, kept = cache
        # both reads around the write must see the transform running, or the write missed it
        acqcase.require(before & TRANSFORM and after & TRANSFORM,
                        f"ACQ_CACHE read {before:#x} before and {after:#x} after the write, so the write did not "
                        "land during the transform")
        occupied, memory = kept & 0xFF, kept >> regs.ACACHE_MEM_LSB & 0xFF
        acqcase.require(not kept & TRANSFORM and bin(occupied).count("1") == 1 and memory == occupied,
                        f"ACQ_CACHE read {kept:#x} after the second request, expected one region that holds a "
                        "memory code and no transform running")

        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 4, f"{len(records)} records, expected 4")
        sat = satellite()
        for seq, cached in enumerate((0, 0, 1, 0)):
            fields, _, _ = records[seq]
            lag = sat.lag_at(fields["stamp"], acqcase.RATE_ONE)
            acqcase.expect_found(fields, 0, 0, round(lag), what=f"request {seq}")
            acqcase.require(fields["sequence"] == seq and fields["cached"] == cached,
                            f"request {seq}: sequence {fields['sequence']} cached bit {fields['cached']}, "
                            f"expected {seq} and {cached}")
        return (f"entry dropped after a write in its transform (ACQ_CACHE {before:#x} and {after:#x} around it), "
                f"kept on the next transform ({kept:#x}), and removed under a search that hit it")
    return acqcase.run_check(lib, run)
