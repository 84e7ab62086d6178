"""Monitor records in the symbol ring: the replay finds them, and the comparison fails on any difference."""

import os
import shutil

import pytest

from jndmodel import check, codeless, codes, context, defs, regs, siggen
from jndmodel.cases import Case
from jndmodel.top import read_host_log, replay
from fakebench import write_axi_log, write_host_log

RATE = 10.23e6 / siggen.SAMPLE_RATE
WINDOW = regs.CODELESS_WINDOW


def build_case(directory, present=True, reads=None):
    case = Case("monitor_roundtrip", samples=9000)
    if not present:
        case.params["codeless"] = 0
    code = codes.e5b_like(0x0A5, 0x1F3, code_len=100)
    case.add_model_signal(0, siggen.Signal([siggen.Component(code)], chip_rate=RATE, doppler=800.0, amplitude=2.0))
    case.queue(1, 0x20000, 0x4000)
    words = context.make_words(code, carr_rate=siggen.carrier_rate_word(800.0), code_rate=siggen.code_rate_word(RATE),
                               start_sample=defs.FE_DELAY + 550)
    case.start_channel(6, words)
    write = case.w if present else case.we
    for offset, value in ((regs.MON_AID, 6), (regs.MON_CHIP_RATIO, 0x2000), (regs.MON_CARR_RATIO, 0x8000),
                          (regs.MON_SPACING, 1 << 25), (regs.MON_SUBCARRIER, 4), (regs.MON_PLL_K1, 0x10_2000),
                          (regs.MON_SLL_K1, 0x08_1000), (regs.MON_SLL_TAP, 3), (regs.MON_ALARM_MASK, 0x1F),
                          (regs.MON_CTRL, 0x107)):
        write(WINDOW + offset, value)
    (case.rv if present else case.re)(WINDOW + regs.MON_CTRL)
    case.re(WINDOW + 0x40)
    case.we(WINDOW + regs.MON_STATUS, 1)
    case.wait(6000)
    (case.rv if present else case.re)(WINDOW + regs.MON_RECORD_COUNT)
    case.wait(8900)
    case.write(directory)
    if reads is None:
        # the record count that the read should give, from a first replay
        write_host_log(directory, {})
        first = replay(directory).segments[0]
        access = [a for a in first_accesses(directory) if a.addr == WINDOW + regs.MON_RECORD_COUNT][0]
        count = sum(1 for r in first.monitor.records if r.n_end + codeless.RECORD_SAMPLES < access.sample)
        reads = {WINDOW + regs.MON_CTRL: 0x107, WINDOW + regs.MON_RECORD_COUNT: count}
    write_host_log(directory, reads)
    return write_axi_log(directory)


def first_accesses(directory):
    return read_host_log(os.path.join(directory, "host_log.txt"))[0].accesses


@pytest.fixture(scope="module")
def case_dir(tmp_path_factory):
    directory = str(tmp_path_factory.mktemp("monitor_roundtrip"))
    return directory, build_case(directory)


def run_check(directory):
    lines = []
    return check.check(directory, out=lines.append), lines


def edited(directory, tmp_path, edit):
    target = str(tmp_path / "copy")
    shutil.copytree(directory, target)
    path = os.path.join(target, "axi_writes.txt")
    lines = open(path).read().splitlines()
    open(path, "w").write("\n".join(edit(lines)) + "\n")
    return target


def words_of(lines):
    """(line, beat) of every word of the symbol ring, in order."""
    return [(number, beat) for number, line in enumerate(lines) for beat in range(len(line.split()) - 2)]


def test_records_are_found_and_compared(case_dir):
    directory, expected = case_dir
    monitor = expected.segments[0].monitor
    assert len(monitor.records) >= 10
    assert monitor.records[0].first and not any(r.first for r in monitor.records[1:])
    status, lines = run_check(directory)
    assert status == 0, lines
    assert f"{len(monitor.records)} records compared" in lines[-1]


def test_a_flipped_bit_in_a_delay_sum_fails(case_dir, tmp_path):
    directory, expected = case_dir

    def flip(lines):
        # word 0 of entry 11 (delay 10) of the third record
        target = words_of(lines)[2 * (2 * defs.MON_ENTRIES + 11)]
        parts = lines[target[0]].split()
        parts[2 + target[1]] = f"{int(parts[2 + target[1]], 16) ^ (1 << 7):016x}"
        lines[target[0]] = " ".join(parts)
        return lines

    status, lines = run_check(edited(directory, tmp_path, flip))
    assert status == 1
    assert any("entry 11 (delay 10) word 0" in line for line in lines)


def test_a_lost_entry_fails(case_dir, tmp_path):
    directory, _ = case_dir

    def drop_entry(lines):
        # both words of entry 5 of the first record, wherever the bursts split them
        drop = set(words_of(lines)[10:12])
        out = []
        for number, line in enumerate(lines):
            parts = line.split()
            beats = [p for beat, p in enumerate(parts[2:]) if (number, beat) not in drop]
            if beats:
                out.append(" ".join(parts[:2] + beats))
        # the ring offsets of later bursts no longer follow on, which the comparison reports too
        return out

    status, lines = run_check(edited(directory, tmp_path, drop_entry))
    assert status == 1


def test_a_missing_record_fails(case_dir, tmp_path):
    directory, expected = case_dir
    per_record = 2 * defs.MON_ENTRIES
    count = len(expected.segments[0].monitor.records)

    def keep_first_records(lines):
        keep = set(words_of(lines)[:per_record * (count - 4)])
        out = []
        for number, line in enumerate(lines):
            parts = line.split()
            beats = [p for beat, p in enumerate(parts[2:]) if (number, beat) in keep]
            if beats:
                out.append(" ".join(parts[:2] + beats))
        return out

    status, lines = run_check(edited(directory, tmp_path, keep_first_records))
    assert status == 1
    assert any("not in memory" in line for line in lines)


def test_register_reads_of_the_window_are_checked(tmp_path):
    build_case(str(tmp_path / "bad"), reads={WINDOW + regs.MON_CTRL: 0x106, WINDOW + regs.MON_RECORD_COUNT: 99})
    status, lines = run_check(str(tmp_path / "bad"))
    assert status == 1
    assert any("read 0900" in line for line in lines)
    assert any("MON_RECORD_COUNT 99" in line for line in lines)


def test_a_build_without_the_monitor_answers_slverr(tmp_path):
    directory = str(tmp_path / "absent")
    expected = build_case(directory, present=False, reads={})
    assert expected.segments[0].monitor is None
    status, lines = run_check(directory)
    # the case has no other record, so only the window's answers are judged
    assert not [line for line in lines if line.startswith("MISMATCH")], lines
