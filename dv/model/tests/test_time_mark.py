"""Time marks on a reset period's own cycles: cycle 0 counts, a mark high when the reset ends does not."""

import os

from jndmodel import regs, top
from jndmodel.cases import Case

RELEASE = 8 * 100 + 13


def read(addr, data, cycle):
    return f"R {addr:04x} {data:08x} OKAY {cycle} {cycle // 8}"


def write_case(directory, reads=None):
    case = Case("time_mark_release", samples=900)
    case.params["time_mark_release"] = [0, 0.3, 4, 1, -0.5, 4, 1, 200.6, 4]
    case.params["time_mark_reset"] = [1, 2, 6]
    case.write(directory)
    setup = [
        f"W {regs.queue(0, regs.Q_RING_BASE):04x} 00010000 OKAY 10 1",
        f"W {regs.queue(0, regs.Q_RING_SIZE):04x} 00008000 OKAY 20 2",
        f"W {regs.queue(0, regs.Q_CTRL):04x} 00000001 OKAY 30 3",
        f"W {regs.REG_EPOCH_START_LO:04x} 00000028 OKAY 40 5",
        f"W {regs.REG_EPOCH_PERIOD:04x} 00001000 OKAY 50 6",
        f"W {regs.REG_EPOCH_CTRL:04x} 00000001 OKAY 60 7",
    ]
    if reads is None:
        reads = ([read(regs.REG_TMARK_COUNT, 1, 70), read(regs.REG_TMARK_LO, 0, 78), read(regs.REG_TMARK_HI, 0, 86),
                  read(regs.REG_INT_STATUS, 1 << regs.INT_TIME_MARK, 94)],
                 [read(regs.REG_TMARK_COUNT, 0, 100), read(regs.REG_TMARK_LO, 0, 108),
                  read(regs.REG_INT_STATUS, 0, 116), read(regs.REG_TMARK_COUNT, 1, 260),
                  read(regs.REG_TMARK_LO, 200, 268), read(regs.REG_TMARK_HI, 0, 276)])
    log = (setup + reads[0] + [f"RESET 0000 0000000b - {RELEASE - 13} {(RELEASE - 13) // 8}",
                               f"RELEASE 0000 {RELEASE:08x} - 0 0"]
           + [line.replace("00000028", "00000030") for line in setup] + reads[1])
    with open(os.path.join(directory, "host_log.txt"), "w") as handle:
        handle.write("\n".join(log) + "\n")


def test_release_marks_on_the_front_end_timeline(tmp_path):
    write_case(str(tmp_path))
    params = top.read_params(os.path.join(str(tmp_path), "params.txt"))
    segments = top.read_host_log(os.path.join(str(tmp_path), "host_log.txt"))
    assert top.mark_rises(params, segments) == [0.3, RELEASE - 0.5, RELEASE + 200.6]


def test_cycle_zero_counts_and_a_mark_high_at_release_does_not(tmp_path):
    write_case(str(tmp_path))
    expected = top.replay(str(tmp_path))
    first, second = expected.segments
    assert not first.problems and not second.problems
    assert [(s.sample, s.tmark_seen, s.tmark) for s in first.record_sets] == [(40, True, 0)]
    assert [(s.sample, s.tmark_seen, s.tmark) for s in second.record_sets] == [(48, True, 200)]


def test_wrong_mark_reads_are_reported(tmp_path):
    reads = ([read(regs.REG_TMARK_COUNT, 0, 70), read(regs.REG_TMARK_LO, 0, 78), read(regs.REG_TMARK_HI, 0, 86),
              read(regs.REG_INT_STATUS, 0, 94)],
             [read(regs.REG_TMARK_COUNT, 1, 100), read(regs.REG_TMARK_LO, 0xFFFFFFFF, 108),
              read(regs.REG_TMARK_COUNT, 2, 260), read(regs.REG_TMARK_LO, 199, 268), read(regs.REG_TMARK_HI, 1, 276)])
    write_case(str(tmp_path), reads)
    expected = top.replay(str(tmp_path))
    first, second = expected.segments
    assert any("read 0140 gave 0" in p for p in first.problems)
    assert any("INT_STATUS bit 17 clear" in p for p in first.problems)
    assert not any("TMARK_HI" in p for p in first.problems)
    assert any("read 0140 gave 1 at sample 12" in p for p in second.problems)
    assert any("TMARK_LO read 4294967295" in p for p in second.problems)
    assert any("read 0140 gave 2" in p for p in second.problems)
    assert any("TMARK_LO read 199" in p for p in second.problems)


def test_tmark_hi_is_the_latched_half(tmp_path):
    reads = ([read(regs.REG_TMARK_LO, 0, 78), read(regs.REG_TMARK_HI, 1, 86)], [])
    write_case(str(tmp_path), reads)
    first = top.replay(str(tmp_path)).segments[0]
    assert any("TMARK_HI read 0x1" in p for p in first.problems)
