"""Two flushes during one search up to the limit of eight held requests, an abort with and right after a
flush, and a reset with flushed records still due."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

ENGINES = 1
LOG2N = 12
SIZE = 1 << LOG2N
CODE = e5b_code(0x3C5A, 0x0E71)
CODE_LEN = 1023
PERIOD = SIZE // 2
DOPPLER_HZ = -900.0
HELD_LIMIT = 8
RESET_CYCLES = 13

# Host program times, in samples of each reset period
PUSH_A = 300
PUSH_B = 2200
PUSH_C = 4100
RESET_AT = PUSH_C + 150
PUSH_AFTER_RESET = 100
ABORT_RECORD_SAMPLES = (3 * SIZE + 200) // 8 + 2

# Records of the first reset period: (sequence, status, stamped)
FIRST_FLUSH = 3
SECOND_FLUSH = 4
BEFORE_RESET = ([(0, defs.ACQ_ABORTED, True)]
                + [(seq, defs.ACQ_ABORTED, False) for seq in range(1, 9)]
                + [(9, defs.ACQ_ABORTED, True), (10, defs.ACQ_ABORTED, False), (11, defs.ACQ_ABORTED, False),
                   (12, defs.ACQ_INVALID, False)])
AFTER_RESET = [(0, defs.ACQ_FOUND, True)] + [(seq, defs.ACQ_INVALID, False) for seq in range(1, 5)]


def satellite():
    return AcqSatellite(0, CODE, CODE_LEN, CODE_LEN / PERIOD, 1733, DOPPLER_HZ, amplitude=0.5)


def words(valid=True, variant=None):
    """The search request, or for `variant` k the fields of word 0 that tell the flushed requests apart."""
    fields = dict(input=0, log2n=LOG2N, segments=1, ho_en=False, ho_channel=0)
    if variant is not None:
        fields = dict(input=variant % 4, log2n=LOG2N + variant % 2, segments=1 + variant % 3,
                      ho_en=variant % 2 == 1, ho_channel=variant + 40)
    size = 1 << fields["log2n"]
    fine = acqcase.cell_of(DOPPLER_HZ, size, acqcase.RATE_ONE)
    return acqcase.request_words(quant=1, code_len=CODE_LEN, code=CODE, fine_start=fine,
                                 coarse_first=0 if valid else -size, zone=4, threshold=2 << 12, **fields)


def record_fields(seq):
    """Word 0 fields that a request's own record carries, by sequence number of the first reset period."""
    staged = words(variant=seq) if seq in range(1, 9) or seq in (10, 11) else words(valid=seq != 12)
    request = acqcase.acq.Request(staged)
    return dict(input=request.input, LOG2N=request.log2n, segments=request.segments, HO_EN=int(request.ho_en),
                channel=request.ho_channel)


SAMPLES = RESET_AT + 10 + PUSH_AFTER_RESET + acqcase.bound_samples(words()) + 600


class Staging:
    """Writes only the staging registers that differ from the request staged before."""

    def __init__(self, host):
        self.host = host
        self.current = {}

    def __call__(self, staged):
        changed = {offset: value for offset, value in staged.items() if self.current.get(offset) != value}
        self.host.stage(changed)
        self.current = dict(staged)


def status(waiting, seq, stage=defs.ACQ_STAGE_SNAPSHOT):
    return (seq << regs.ASTAT_SEQ_LSB) | (stage << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY) | waiting


def build(case):
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    stage = Staging(host)
    write_idx = case.queue_reg(defs.Q_ACQ, case.reg.Q_WRITE_IDX)
    record_bytes = defs.ACQ_WORDS * 8

    case.comment("a search, three requests behind it and a flush")
    stage(words())
    case.wait(PUSH_A)
    host.push()
    for seq in range(1, 1 + FIRST_FLUSH):
        stage(words(variant=seq))
        host.push()
    host.read(regs.ACQ_STATUS, status(FIRST_FLUSH, 0))
    host.ctrl(flush=True)
    host.read(regs.ACQ_STATUS, status(0, 0))

    case.comment("four more fit, the fifth finds the FIFO full")
    for seq in range(1 + FIRST_FLUSH, 1 + FIRST_FLUSH + SECOND_FLUSH):
        stage(words(variant=seq))
        host.push()
    host.push(refused=True)
    host.read(regs.ACQ_STATUS, status(defs.ACQ_FIFO_DEPTH, 0))
    host.read(regs.ACQ_REFUSED_COUNT, 1)
    host.read(regs.ACQ_NEXT_SEQ, 8)

    case.comment("second flush: seven flushed records due, so one push fits and the next reaches eight held")
    host.ctrl(flush=True)
    host.read(regs.ACQ_STATUS, status(0, 0))
    stage(words(variant=8))
    host.push()
    host.push(refused=True)
    host.read(regs.ACQ_STATUS, status(1, 0))
    host.read(regs.ACQ_REFUSED_COUNT, 2)
    host.read(regs.ACQ_NEXT_SEQ, 9)

    case.comment("abort and flush in one write: the aborted record first, then the eight flushed in order")
    host.ctrl(abort=True, flush=True)
    acqcase.poll(case, write_idx, 9 * record_bytes, 0xFFFFFFFF, PUSH_A + 100 + ABORT_RECORD_SAMPLES + 100)
    host.read(regs.ACQ_STATUS, 0, 0x7F)
    host.read(regs.ACQ_DONE_COUNT, 9)

    case.comment("a search and two requests, a flush and an abort right after it, then an invalid push")
    case.wait(PUSH_B)
    stage(words())
    host.push()
    for seq in (10, 11):
        stage(words(variant=seq))
        host.push()
    host.read(regs.ACQ_STATUS, status(2, 9))
    host.ctrl(flush=True)
    host.ctrl(abort=True)
    stage(words(valid=False))
    host.push()
    acqcase.poll(case, write_idx, 13 * record_bytes, 0xFFFFFFFF, PUSH_B + 100 + ABORT_RECORD_SAMPLES + 100)
    host.read(regs.ACQ_STATUS, 0, 0x7F)
    host.read(regs.ACQ_DONE_COUNT, 13)
    host.read(regs.ACQ_NEXT_SEQ, 13)

    case.comment("a search with seven flushed and one waiting, then a reset")
    case.wait(PUSH_C)
    stage(words())
    host.push()
    for flushed in (4, 3):
        for _ in range(flushed):
            host.push()
        host.ctrl(flush=True)
    host.push()
    host.push(refused=True)
    host.read(regs.ACQ_STATUS, status(1, 13))
    host.read(regs.ACQ_REFUSED_COUNT, 3)
    # the new cycle 0 falls on front-end cycle 8 * RESET_AT + 3 + RESET_CYCLES, a whole sample
    case.wait(RESET_AT)
    case.reset(RESET_CYCLES)

    case.comment("first access in the first cycle after reset, and nothing left of the flushed requests")
    host.read(regs.ACQ_STATUS, 0)
    host.read(regs.ACQ_NEXT_SEQ, 0)
    host.read(regs.ACQ_DONE_COUNT, 0)
    host.read(regs.ACQ_REFUSED_COUNT, 0)
    case.r(write_idx, 0)

    case.comment("a search and four waiting fit at once, the fifth finds the FIFO full")
    host = acqcase.setup(case)
    stage = Staging(host)
    stage(words())
    case.wait(PUSH_AFTER_RESET)
    host.push()
    stage(words(valid=False))
    for _ in range(defs.ACQ_FIFO_DEPTH):
        host.push()
    host.push(refused=True)
    host.read(regs.ACQ_STATUS, status(defs.ACQ_FIFO_DEPTH, 0))
    host.read(regs.ACQ_REFUSED_COUNT, 1)
    total = 1 + defs.ACQ_FIFO_DEPTH
    limit = PUSH_AFTER_RESET + 100 + acqcase.bound_samples(words())
    acqcase.poll(case, write_idx, total * record_bytes, 0xFFFFFFFF, limit)
    host.read(regs.ACQ_DONE_COUNT, total)
    host.read(regs.ACQ_NEXT_SEQ, total)

    case.check("host_log")
    case.check("case", module="top_acq_flush_twice", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        before = acqcase.case_records(directory, segment=0)
        seen = [(f["sequence"], f["status"], f["stamp"] != 0) for f, _, _ in before]
        acqcase.require(seen == BEFORE_RESET, f"before the reset (sequence, status, stamped) {seen}, "
                                              f"expected {BEFORE_RESET}")
        for fields, _, _ in before:
            own = record_fields(fields["sequence"])
            got = {name: fields[name] for name in own}
            acqcase.require(got == own, f"record {fields['sequence']}: word 0 fields {got}, its request had {own}")
        after = acqcase.case_records(directory, segment=1)
        seen = [(f["sequence"], f["status"], f["stamp"] != 0) for f, _, _ in after]
        acqcase.require(seen == AFTER_RESET, f"after the reset (sequence, status, stamped) {seen}, "
                                             f"expected {AFTER_RESET}")
        release = [line.split() for line in open(Path(directory) / "host_log.txt") if line.startswith("RELEASE")]
        shift = int(release[0][2], 16) // 8
        fields, _, _ = after[0]
        lag = satellite().lag_at(fields["stamp"] + shift, acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="search after the reset")
        return (f"{len(before)} records before the reset in order with their own fields, none of the flushed "
                "ones still due, and the search after it found")
    return acqcase.run_check(lib, run)
