"""The acquisition replay's flush rules on a written-out host log: the limit of eight held requests, the
record order of two flushes and an abort with a flush, and a reset with flushed records due."""

import pytest

from jndmodel import acq, acqrun, defs, regs
from jndmodel.top import Access

WINDOW = regs.ACQ_WINDOW
RECORD_CYCLE = 8 * 1500


class Log:
    """Host accesses one sample apart, as the testbench logs them."""

    def __init__(self):
        self.accesses = []

    def add(self, cmd, offset, data, resp="OKAY"):
        sample = 10 + len(self.accesses)
        self.accesses.append(Access(cmd, WINDOW + offset, data, resp, 8 * sample + 3, sample, 0xF,
                                    len(self.accesses) + 1))

    def stage(self, segments=1):
        cfg = (defs.ACQ_LOG2N_MIN << defs.ACFG_LOG2N_LSB) | (segments << defs.ACFG_SEGMENTS_LSB)
        self.add("W", regs.ACQ_CFG, cfg)
        self.add("W", regs.ACQ_RATE, 1 << 31)
        self.add("W", regs.ACQ_CELLS, 1 | (1 << 16))

    def push(self, resp="OKAY"):
        self.add("W" if resp == "OKAY" else "WE", regs.ACQ_PUSH, 1, resp)

    def ctrl(self, abort=False, flush=False):
        self.add("W", regs.ACQ_CTRL, (int(abort) << regs.ACTRL_ABORT) | (int(flush) << regs.ACTRL_FLUSH))


def two_flushes(answers=None):
    """A search, three flushed, four more flushed, one more, then an abort with a flush.

    answers replaces the answers of the pushes by their index among the pushes.
    """
    answers = answers or {}
    log = Log()
    log.stage()
    plan = ["OKAY"] * 4 + ["flush"] + ["OKAY"] * 4 + ["SLVERR", "flush", "OKAY", "SLVERR"]
    index = 0
    for step in plan:
        if step == "flush":
            log.ctrl(flush=True)
            continue
        log.push(answers.get(index, step))
        index += 1
    log.ctrl(abort=True, flush=True)
    return log


def records_for(stamps, statuses, first=0):
    """Record words in ring order for sequence numbers first, first + 1, ... with the given stamps and statuses."""
    staging = {regs.ACQ_CFG: (defs.ACQ_LOG2N_MIN << defs.ACFG_LOG2N_LSB) | (1 << defs.ACFG_SEGMENTS_LSB),
               regs.ACQ_RATE: 1 << 31, regs.ACQ_CELLS: 1 | (1 << 16)}
    request = acq.Request(staging)
    out = []
    for index, (stamp, status) in enumerate(zip(stamps, statuses)):
        record = acq.expected_record(request, first + index, status, stamp)
        out.append((index * acqrun.RECORD_BYTES, acq.pack_record(record)))
    return out


def replay(log, records, end_sample=4000):
    cycles = {offset: RECORD_CYCLE + 4 * index for index, (offset, _) in enumerate(records)}
    run = acqrun.AcqReplay(log.accesses, None, None, records, end_sample, record_cycles=cycles).run()
    run.resolve()
    run.finish()
    run.check_fifo()
    run.check_reads()
    run.compare(end_sample)
    return run


# the search's push is answered at sample 13, so the idle engine stamps it at 14 to 16
STAMPS = [15] + [0] * 8
ABORTED = [defs.ACQ_ABORTED] * 9


def test_two_flushes_and_the_limit_of_eight_pass():
    log = two_flushes()
    run = replay(log, records_for(STAMPS, ABORTED))
    assert run.problems == []
    assert [p.flushed_at is not None for p in run.pushed] == [False] + [True] * 8


@pytest.mark.parametrize("index, answer, text", [
    (10, "OKAY", "push accepted with 8 requests held"),
    (9, "SLVERR", "push refused, but at most"),
    (7, "SLVERR", "push refused, but at most"),
    (8, "OKAY", "push accepted with 4 requests waiting"),
])
def test_wrong_push_answers_are_reported(index, answer, text):
    log = two_flushes({index: answer})
    accepted = sum(a.resp == "OKAY" for a in log.accesses if a.addr == WINDOW + regs.ACQ_PUSH)
    run = replay(log, records_for(STAMPS[:accepted], ABORTED[:accepted]))
    assert any(text in problem for problem in run.problems), run.problems


def test_records_out_of_order_are_reported():
    log = two_flushes()
    records = records_for(STAMPS, ABORTED)
    records[4], records[5] = (records[4][0], records[5][1]), (records[5][0], records[4][1])
    run = replay(log, records)
    assert any("ring order" in problem for problem in run.problems), run.problems


def test_a_flushed_request_that_ran_is_reported():
    log = two_flushes()
    stamps = list(STAMPS)
    stamps[1] = 4000
    run = replay(log, records_for(stamps, ABORTED))
    assert any("request 1: the flush" in problem for problem in run.problems), run.problems


def test_reset_drops_the_flushed_records_still_due():
    log = two_flushes()
    log.accesses.pop()
    # a reset cuts the search in its snapshot, so neither it nor the flushed requests have records
    run = replay(log, [], end_sample=60)
    assert run.problems == []
    run = replay(log, records_for([0, 0], ABORTED[:2], first=1), end_sample=60)
    assert any("ring order" in problem for problem in run.problems), run.problems
