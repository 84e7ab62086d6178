"""Replay across a reset: sample lines and strobe phases move with the release cycle."""

import os

import numpy as np

from jndmodel import regs, top
from jndmodel.cases import Case
from jndmodel.meas import HEADER_PHASES_LSB

PHASES = [1, 6, 3, 0]
RELEASE = 8 * 700 + 5


def write_case(directory):
    case = Case("reset_replay", samples=12000)
    case.params.update(phase0=PHASES[0], phase1=PHASES[1], phase2=PHASES[2], phase3=PHASES[3])
    case.missing(1, 100)
    case.write(directory)
    log = [
        f"W {regs.queue(0, regs.Q_RING_BASE):04x} 00010000 OKAY 10 1",
        f"W {regs.queue(0, regs.Q_RING_SIZE):04x} 00010000 OKAY 20 2",
        f"W {regs.queue(0, regs.Q_CTRL):04x} 00000001 OKAY 30 3",
        f"W {regs.REG_EPOCH_START_LO:04x} 00000190 OKAY 40 5",
        f"W {regs.REG_EPOCH_PERIOD:04x} 00001000 OKAY 50 6",
        f"W {regs.REG_EPOCH_CTRL:04x} 00000001 OKAY 60 7",
        f"RESET 0000 0000000e - {RELEASE - 20} {(RELEASE - 20) // 8}",
        f"RELEASE 0000 {RELEASE:08x} - 0 0",
        f"W {regs.queue(0, regs.Q_RING_BASE):04x} 00010000 OKAY 10 1",
        f"W {regs.queue(0, regs.Q_RING_SIZE):04x} 00010000 OKAY 20 2",
        f"W {regs.queue(0, regs.Q_CTRL):04x} 00000001 OKAY 30 3",
        f"W {regs.REG_EPOCH_START_LO:04x} 00000190 OKAY 40 5",
        f"W {regs.REG_EPOCH_PERIOD:04x} 00001000 OKAY 50 6",
        f"W {regs.REG_EPOCH_CTRL:04x} 00000001 OKAY 60 7",
        f"R {regs.cond(1, regs.COND_MISS_COUNT):04x} 00000000 OKAY 3000 375",
    ]
    with open(os.path.join(directory, "host_log.txt"), "w") as handle:
        handle.write("\n".join(log) + "\n")


def test_segments_phases_and_line_mapping(tmp_path):
    directory = str(tmp_path)
    write_case(directory)
    expected = top.replay(directory)
    first, second = expected.segments
    assert first.end_sample == (RELEASE - 20) // 8
    assert [s.sample for s in first.record_sets] == [400]
    assert [s.sample for s in second.record_sets] == [400, 400 + 4096, 400 + 2 * 4096]
    # the divider restarts at the release, so every phase moves by the release cycle
    header = second.record_sets[0].words()[0]
    phases = [(header >> (HEADER_PHASES_LSB + 3 * k)) & 7 for k in range(4)]
    assert phases == [(p - RELEASE) % 8 for p in PHASES]
    header = first.record_sets[0].words()[0]
    assert [(header >> (HEADER_PHASES_LSB + 3 * k)) & 7 for k in range(4)] == PHASES
    # the missing strobe of line 100 fell in the first segment, so the second one counts none
    assert not second.problems


def test_a_miss_count_read_that_disagrees_is_reported(tmp_path):
    directory = str(tmp_path)
    write_case(directory)
    path = os.path.join(directory, "host_log.txt")
    text = open(path).read().replace("00000000 OKAY 3000 375", "00000001 OKAY 3000 375")
    open(path, "w").write(text)
    expected = top.replay(directory)
    address = f"{regs.cond(1, regs.COND_MISS_COUNT):04x}"
    assert any(address in problem for problem in expected.segments[1].problems)


def test_an_epoch_ctrl_write_ends_the_old_schedule_after_its_sample():
    # epochs of the first arm fall on 500 and 4596
    arms = [(100, 1, 500, 4096)]
    assert top.epoch_schedule(arms, 10000, []) == [500, 4596, 8692]
    # a clear or a new arm answered in sample m keeps an epoch on m and drops one on m + 1
    for enable in (0, 1):
        later = (0x7FFFF000, 4096)
        assert top.epoch_schedule(arms + [(4596, enable) + later], 10000, []) == [500, 4596]
        assert top.epoch_schedule(arms + [(4595, enable) + later], 10000, []) == [500]
    # a new arm starts no earlier than m + 2
    assert top.epoch_schedule(arms + [(4595, 1, 4597, 4096)], 10000, []) == [500, 4597, 8693]
