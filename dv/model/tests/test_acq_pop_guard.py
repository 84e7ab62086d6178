"""The acquisition replay's rules for an abort that meets a pop and for writes to a guarded template."""

from jndmodel import acq, acqrun, defs, regs
from jndmodel.top import Access

WINDOW = regs.ACQ_WINDOW
LOG2N = defs.ACQ_LOG2N_MIN
# a two-segment request at one point per sample has a snapshot of this many samples
SNAPSHOT = 3 * (1 << LOG2N) // 2


class Log:
    """Host accesses at given cycles, as the testbench logs them."""

    def __init__(self):
        self.accesses = []

    def add(self, cycle, cmd, offset, data, resp="OKAY"):
        self.accesses.append(Access(cmd, WINDOW + offset, data, resp, cycle, cycle // defs.CLK_PER_SAMPLE, 0xF,
                                    len(self.accesses) + 1))
        return self.accesses[-1]

    def stage(self, cycle, ho_en=False, template=0, channel=5):
        cfg = (LOG2N << defs.ACFG_LOG2N_LSB) | (2 << defs.ACFG_SEGMENTS_LSB)
        ho_ctrl = channel | (int(ho_en) << defs.AHO_EN) | (template << defs.AHO_TEMPLATE_LSB)
        for offset, value in ((regs.ACQ_CFG, cfg), (regs.ACQ_RATE, 1 << 31), (regs.ACQ_CELLS, 1 | (1 << 16)),
                              (regs.ACQ_HO_CTRL, ho_ctrl)):
            self.add(cycle, "W", offset, value)
            cycle += 10
        return cycle

    def push(self, cycle):
        return self.add(cycle, "W", regs.ACQ_PUSH, 1)

    def abort(self, cycle, flush=False):
        return self.add(cycle, "W", regs.ACQ_CTRL, (1 << regs.ACTRL_ABORT) | (int(flush) << regs.ACTRL_FLUSH))

    def template_data(self, cycle, value, resp="OKAY"):
        return self.add(cycle, "W" if resp == "OKAY" else "WE", regs.ACQ_TPL_DATA, value, resp)


def record(log, seq, status, stamp):
    """Record words of request seq from the staging registers that its push copied."""
    run = acqrun.AcqReplay(log.accesses, None, None, [], 0).run()
    expected = acq.expected_record(run.pushed[seq].request, seq, status, stamp)
    return acq.pack_record(expected)


def replay(log, records, end_sample=20000):
    """records: (status, stamp, cycle written) per request in ring order."""
    ring = [(index * acqrun.RECORD_BYTES, record(log, index, status, stamp))
            for index, (status, stamp, _) in enumerate(records)]
    cycles = {index * acqrun.RECORD_BYTES: written for index, (_, _, written) in enumerate(records)}
    run = acqrun.AcqReplay(log.accesses, None, None, ring, end_sample, record_cycles=cycles).run()
    run.resolve()
    run.check_fifo()
    run.check_templates()
    run.compare(end_sample)
    return run


# Request 0 starts on an idle engine, an abort at cycle 3,203 stops it in its snapshot, and its record
# is written at cycle 4,203. Request 1 waits behind it and is popped once that record is pushed.
STAMP = 8
FIRST_ABORT = 3203
FIRST_RECORD = 4203


def queued_pair(second_abort=None, ho_en=False):
    log = Log()
    cycle = log.stage(10, ho_en=ho_en, template=1)
    log.push(cycle)
    log.push(cycle + 9)
    log.abort(FIRST_ABORT)
    if second_abort is not None:
        log.abort(second_abort)
    return log


def test_abort_at_the_pop_gives_a_record_with_stamp_0():
    log = queued_pair(second_abort=FIRST_RECORD - 50)
    run = replay(log, [(defs.ACQ_ABORTED, STAMP, FIRST_RECORD), (defs.ACQ_ABORTED, 0, FIRST_RECORD + 40)])
    assert run.problems == []
    assert [p.popped_abort for p in run.pushed] == [False, True]
    assert run.pushed[1].abort_line == log.accesses[-1].line


def test_record_with_stamp_0_needs_a_flush_or_an_abort_at_its_pop():
    log = queued_pair()
    run = replay(log, [(defs.ACQ_ABORTED, STAMP, FIRST_RECORD), (defs.ACQ_ABORTED, 0, FIRST_RECORD + 40)])
    assert any("neither a flush nor an abort" in problem for problem in run.problems), run.problems


def test_one_abort_aborts_one_request():
    log = queued_pair(second_abort=FIRST_RECORD - 50)
    cycle = log.accesses[-1].cycle
    log.accesses.insert(len(log.accesses) - 2, Access("W", WINDOW + regs.ACQ_PUSH, 1, "OKAY", 200, 25, 0xF, 0))
    for line, access in enumerate(log.accesses, 1):
        access.line = line
    assert log.accesses[-1].cycle == cycle
    run = replay(log, [(defs.ACQ_ABORTED, STAMP, FIRST_RECORD), (defs.ACQ_ABORTED, 0, FIRST_RECORD + 40),
                       (defs.ACQ_ABORTED, 0, FIRST_RECORD + 80)])
    assert any("request 2: aborted with stamp 0" in problem for problem in run.problems), run.problems


def test_abort_after_the_pop_must_abort_the_request():
    # request 1 starts in sample 528 (stamp 530), so its pop is in cycles 4,218 to 4,225
    stamp = 530
    log = queued_pair(second_abort=8 * (stamp - 2) + 20)
    run = acqrun.AcqReplay(log.accesses, None, None, [
        (0, record(log, 0, defs.ACQ_ABORTED, STAMP)), (acqrun.RECORD_BYTES, record(log, 1, defs.ACQ_NOT_FOUND, stamp))],
        20000, record_cycles={0: FIRST_RECORD, acqrun.RECORD_BYTES: 8 * (stamp + SNAPSHOT) + 500}).run()
    run.resolve()
    assert any("request 1: an abort at cycle" in problem for problem in run.problems), run.problems


def test_abort_before_the_pop_leaves_the_request_alone():
    stamp = 530
    log = queued_pair(second_abort=8 * (stamp - 2) - 20)
    run = acqrun.AcqReplay(log.accesses, None, None, [
        (0, record(log, 0, defs.ACQ_ABORTED, STAMP)), (acqrun.RECORD_BYTES, record(log, 1, defs.ACQ_NOT_FOUND, stamp))],
        20000, record_cycles={0: FIRST_RECORD, acqrun.RECORD_BYTES: 8 * (stamp + SNAPSHOT) + 500}).run()
    run.resolve()
    assert run.problems == []


def guarded(answers):
    """Request 0 names template 1 with HO_EN set; writes to template 1 and 2 while it runs, and to
    template 1 after its record. answers gives the three write answers."""
    log = Log()
    log.add(0, "W", regs.ACQ_TPL_ADDR, 16)
    old = [0x100 + k for k in range(defs.ACQ_TPL_WORDS)]
    for k, value in enumerate(old):
        log.template_data(10 + 10 * k, value)
    cycle = log.stage(200, ho_en=True, template=1)
    log.push(cycle)
    log.add(cycle + 20, "W", regs.ACQ_TPL_ADDR, 16)
    log.template_data(cycle + 40, 0xBAD, answers[0])
    log.add(cycle + 60, "R", regs.ACQ_TPL_ADDR, 16 if answers[0] != "OKAY" else 17)
    log.add(cycle + 80, "W", regs.ACQ_TPL_ADDR, 32)
    log.template_data(cycle + 100, 0x200, answers[1])
    log.abort(FIRST_ABORT)
    log.add(FIRST_RECORD + 400, "W", regs.ACQ_TPL_ADDR, 16)
    log.template_data(FIRST_RECORD + 420, 0x300, answers[2])
    return log, old


def test_writes_to_a_guarded_template_are_refused():
    log, old = guarded(["SLVERR", "OKAY", "OKAY"])
    run = replay(log, [(defs.ACQ_ABORTED, 32, FIRST_RECORD)])
    assert run.problems == []
    # the handoff copies the words that stood at the push, not the later ones
    assert run.pushed[0].templates[16:32] == old
    assert run.templates[16] == 0x300 and run.templates[32] == 0x200


def test_wrong_template_answers_are_reported():
    for answers, text in ((["OKAY", "OKAY", "OKAY"], "answered OKAY, but request 0"),
                          (["SLVERR", "SLVERR", "OKAY"], "template 2 answered SLVERR"),
                          (["SLVERR", "OKAY", "SLVERR"], "template 1 answered SLVERR")):
        log, _ = guarded(answers)
        run = replay(log, [(defs.ACQ_ABORTED, 32, FIRST_RECORD)])
        assert any(text in problem for problem in run.problems), (answers, run.problems)


def test_a_flush_ends_the_guard_at_once():
    log, _ = guarded(["SLVERR", "OKAY", "OKAY"])
    cycle = log.stage(log.accesses[-1].cycle + 20)
    log.push(cycle)
    stamp = cycle // defs.CLK_PER_SAMPLE + 2
    cycle = log.stage(cycle + 10, ho_en=True, template=3)
    log.push(cycle)
    log.abort(cycle + 100, flush=True)
    log.add(cycle + 120, "W", regs.ACQ_TPL_ADDR, 48)
    log.template_data(cycle + 140, 0x400)
    run = replay(log, [(defs.ACQ_ABORTED, 32, FIRST_RECORD), (defs.ACQ_ABORTED, stamp, cycle + 1000),
                       (defs.ACQ_ABORTED, 0, cycle + 1040)], end_sample=(cycle + 5000) // 8)
    assert run.problems == []
    assert run.pushed[2].flushed_at is not None
