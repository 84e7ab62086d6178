"""The acquisition replay and record comparison on a stand-in of the testbench's output."""

import os
import shutil
import subprocess
import sys

import pytest

from jndmodel import acq, acqrun, check, defs, regs
from jndmodel.meas import SET_BYTES
from jndmodel.top import read_host_log, replay

import fakebench

REPO = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))


def assumed_stamps(case_dir):
    """Stamps of an engine that starts each request two samples after the push or the previous search."""
    segment = read_host_log(os.path.join(case_dir, "host_log.txt"))[0]
    run = acqrun.AcqReplay(segment.accesses, None, None, [], 0).run()
    stamps = {}
    ready = 0
    for pushed in run.pushed:
        request = pushed.request
        if request.invalid:
            ready = max(ready, pushed.sample + 2)
            continue
        stamp = max(pushed.sample + 2, ready + 2)
        stamps[pushed.seq] = stamp
        fine, coarse = request.fine_counts
        search = (fine * coarse + 1) * request.segments * request.size // defs.CLK_PER_SAMPLE
        ready = stamp + request.snapshot_samples() + search + 20
    return {0: stamps}


def write_fake_outputs(case_dir, read_data=None):
    fakebench.write_host_log(case_dir, read_data)
    expected = replay(case_dir, acq_stamps=assumed_stamps(case_dir))
    segment = expected.segments[0]
    lines = []
    queue = segment.queues[0]
    records = [record_set.words() for record_set in segment.record_sets]
    for addr, data in fakebench.bursts_for(queue.base, queue.size, queue.start, records):
        lines.append(f"{addr:08x} 0 " + " ".join(f"{w:016x}" for w in data))
    queue = segment.queues[defs.Q_ACQ]
    acq_words = [acq.pack_record(p.expected) for p in segment.acq.pushed]
    for addr, data in fakebench.bursts_for(queue.base, queue.size, queue.start, acq_words):
        lines.append(f"{addr:08x} 0 " + " ".join(f"{w:016x}" for w in data))
    with open(os.path.join(case_dir, "axi_writes.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return segment


@pytest.fixture(scope="module")
def handoff_case(tmp_path_factory):
    directory = str(tmp_path_factory.mktemp("acq_handoff"))
    subprocess.run([sys.executable, os.path.join(REPO, "dv", "tb", "gen_case.py"), "top_acq_handoff", directory],
                   check=True, capture_output=True)
    # the channel is active with generation 1 when the case reads its STATE word
    state = 0x2000 + 0x80 * 17 + 4 * defs.CTX_STATE
    window = regs.ACQ_WINDOW
    reads = {state: 0x102, window + regs.ACQ_DONE_COUNT: 1, window + regs.ACQ_TRANSFORM_COUNT: 1}
    segment = write_fake_outputs(directory, reads)
    return directory, segment


def test_handoff_case_passes_and_starts_the_channel(handoff_case):
    directory, segment = handoff_case
    assert [p.status for p in segment.acq.pushed] == [defs.ACQ_FOUND]
    channel = segment.channels[17]
    assert channel.accepted and not channel.refused
    out = []
    assert check.check(directory, out=out.append) == 0, out
    assert any("acquisition request 0" in line for line in out)


def test_flipped_lag_bit_is_reported(handoff_case, tmp_path):
    directory, _ = handoff_case
    copy = str(tmp_path / "copy")
    shutil.copytree(directory, copy)
    path = os.path.join(copy, "axi_writes.txt")
    lines = open(path).read().splitlines()
    acq_line = [i for i, line in enumerate(lines) if line.startswith("00040000")][0]
    parts = lines[acq_line].split()
    parts[-1] = f"{int(parts[-1], 16) ^ (1 << 48):016x}"
    lines[acq_line] = " ".join(parts)
    open(path, "w").write("\n".join(lines) + "\n")
    out = []
    assert check.check(copy, out=out.append) == 1
    assert any("lag" in line for line in out), out
