"""The comparison finds every record in the rings and fails on any difference."""

import os
import shutil

import pytest

from jndmodel import check, codes, context, defs, regs, siggen
from jndmodel.cases import Case
from fakebench import write_axi_log, write_host_log

RATE = 10.23e6 / siggen.SAMPLE_RATE


def build_case(directory):
    case = Case("roundtrip", samples=30000)
    code = codes.e5b_like(0x0A5, 0x1F3, code_len=1023)
    case.add_model_signal(1, siggen.Signal([siggen.Component(code)], chip_rate=RATE, chip0=-2.5, doppler=800.0,
                                           amplitude=2.0))
    case.queue(0, 0x10000, 0x2000)
    case.epochs(9000, 4096)
    words = context.make_words(code, cfg=1 << defs.CFG_INPUT_LSB, carr_rate=siggen.carrier_rate_word(800.0),
                               code_rate=siggen.code_rate_word(RATE), start_sample=2000)
    case.start_channel(5, words)
    case.start_channel(40, words[:21] + [1500, 0, 0])
    case.start_channel(41, words[:21] + [50, 0, 0], refused=True)
    case.rv(regs.REG_ID)
    case.w(regs.REG_SCRATCH, 0x5A5A1234)
    case.rv(regs.REG_SCRATCH)
    case.rv(regs.channel_word(40, 3))
    case.wait(5000)
    case.rv(regs.channel_word(5, defs.CTX_STATE))
    case.rv(regs.REG_REFUSED_COUNT)
    case.missing(2, 100)
    case.missing(2, 101)
    case.double(2, 200)
    case.rv(regs.cond(2, regs.COND_STROBE))
    case.rv(regs.cond(2, regs.COND_MISS_COUNT))
    case.rv(regs.cond(2, regs.COND_DOUBLE_COUNT))
    case.rv(regs.REG_INT_STATUS)
    case.wait(29000)
    case.write(directory)
    write_host_log(directory, READS)
    return write_axi_log(directory)


EVENTS = (1 << regs.INT_STROBE_MISS) | (1 << regs.INT_STROBE_DOUBLE) | (1 << regs.INT_CMD_REFUSED)
READS = {regs.REG_INT_STATUS: EVENTS, regs.REG_ID: regs.ID_VALUE, regs.REG_SCRATCH: 0x5A5A1234, regs.REG_REFUSED_COUNT: 1,
         regs.channel_word(5, defs.CTX_STATE): 0x102, regs.cond(2, regs.COND_STROBE): 0x100,
         regs.cond(2, regs.COND_MISS_COUNT): 2, regs.cond(2, regs.COND_DOUBLE_COUNT): 1, regs.channel_word(40, 3): codes.taps_of(codes.E5B_POLY_2)[1]}


@pytest.fixture(scope="module")
def case_dir(tmp_path_factory):
    directory = str(tmp_path_factory.mktemp("roundtrip"))
    expected = build_case(directory)
    return directory, expected


def run_check(directory):
    lines = []
    status = check.check(directory, out=lines.append)
    return status, lines


def test_clean_run_passes(case_dir):
    directory, expected = case_dir
    assert len(expected.segments[0].record_sets) == 6
    status, lines = run_check(directory)
    assert status == 0, lines
    assert "6 records compared" in lines[-1]


def test_active_channels_are_in_the_records(case_dir):
    _, expected = case_dir
    first = expected.segments[0].record_sets[0]
    assert first.captures[5].state == defs.CH_ACTIVE
    assert first.captures[40].state == defs.CH_ACTIVE
    assert first.captures[6].state == defs.CH_IDLE


def corrupted(directory, tmp_path, edit):
    target = str(tmp_path / "copy")
    shutil.copytree(directory, target)
    path = os.path.join(target, "axi_writes.txt")
    lines = open(path).read().splitlines()
    lines = edit(lines)
    open(path, "w").write("\n".join(lines) + "\n")
    return target


def test_one_flipped_bit_fails(case_dir, tmp_path):
    directory, _ = case_dir

    def flip(lines):
        parts = lines[3].split()
        parts[4] = f"{int(parts[4], 16) ^ (1 << 40):016x}"
        lines[3] = " ".join(parts)
        return lines

    status, lines = run_check(corrupted(directory, tmp_path, flip))
    assert status == 1
    assert any(line.startswith("MISMATCH") for line in lines)


def test_missing_record_fails(case_dir, tmp_path):
    directory, _ = case_dir
    per_set = len(lines_of(directory)) // 6
    status, lines = run_check(corrupted(directory, tmp_path, lambda lines: lines[:per_set * 2]))
    assert status == 1


def test_no_records_fails(case_dir, tmp_path):
    directory, _ = case_dir
    status, lines = run_check(corrupted(directory, tmp_path, lambda lines: []))
    assert status == 1
    assert any("0 records compared" in line for line in lines)


def test_error_response_rewrites_the_record(case_dir, tmp_path):
    directory, _ = case_dir

    def error_then_retry(lines):
        parts = lines[2].split()
        failed = [parts[0], "2"] + parts[2:]
        # the failing burst, the rest of the record, then the whole record again
        per_set = len(lines) // 6
        return lines[:2] + [" ".join(failed)] + lines[3:per_set] + lines[:per_set] + lines[per_set:]

    status, lines = run_check(corrupted(directory, tmp_path, error_then_retry))
    assert status == 0, lines


def lines_of(directory):
    return open(os.path.join(directory, "axi_writes.txt")).read().splitlines()


def test_register_reads_are_checked(case_dir, tmp_path):
    directory, _ = case_dir
    target = str(tmp_path / "reads")
    shutil.copytree(directory, target)
    write_host_log(target, {**READS, regs.REG_REFUSED_COUNT: 0, regs.channel_word(5, defs.CTX_STATE): 0x101,
                            regs.cond(2, regs.COND_MISS_COUNT): 3})
    status, lines = run_check(target)
    assert status == 1
    assert sum("REFUSED_COUNT" in line or "word 28" in line or "read 028c" in line for line in lines) == 3


def test_interrupt_status_bits_are_checked(case_dir, tmp_path):
    directory, _ = case_dir
    status, lines = run_check(directory)
    assert not any("INT_STATUS" in line for line in lines)
    target = str(tmp_path / "irq")
    shutil.copytree(directory, target)
    write_host_log(target, {**READS, regs.REG_INT_STATUS: 1 << regs.INT_LATE_UPDATE})
    status, lines = run_check(target)
    assert status == 1
    flagged = [line for line in lines if "INT_STATUS" in line]
    assert len(flagged) == 4
