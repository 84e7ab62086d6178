#!/usr/bin/env python3
"""Compares the dumps that the loop received (dumps.txt) with the model's replay: check_dumps.py DIR."""

import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from jndmodel import defs  # noqa: E402
from jndmodel.meas import read_bursts  # noqa: E402
from jndmodel.records import DumpRecord  # noqa: E402
from jndmodel.top import replay  # noqa: E402

# A dump reaches the loop within 700 cycles, so dumps this far before the end must have been read
READ_MARGIN = 700 // defs.CLK_PER_SAMPLE + 4

FIELDS = [name for name in DumpRecord.__dataclass_fields__ if name != "acc"]


_REPLAYS = {}


def replay_of(directory, exact_blanker=True):
    """The model's replay of a case, computed once per run of the checks."""
    key = (str(Path(directory).resolve()), exact_blanker)
    if key not in _REPLAYS:
        # acquisition records in memory give the model their stamps
        writes, times = Path(key[0]) / "axi_writes.txt", Path(key[0]) / "axi_times.txt"
        bursts = read_bursts(str(writes), str(times) if times.exists() else None) if writes.exists() else None
        _REPLAYS[key] = replay(key[0], exact_blanker=exact_blanker, bursts=bursts)
    return _REPLAYS[key]


def read_dumps(directory):
    """(front-end cycle, channel, DumpRecord) per mailbox read, in read order."""
    path = Path(directory) / "dumps.txt"
    if not path.exists():
        raise FileNotFoundError(f"{path.name} is missing")
    dumps = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        tokens = line.split()
        if not tokens:
            continue
        if len(tokens) != 3 or any(c in tokens[2].lower() for c in "xz"):
            raise ValueError(f"dumps.txt line {number} unreadable or unknown: {line[:80]}")
        dumps.append((int(tokens[0]), int(tokens[1]), DumpRecord.unpack(int(tokens[2], 16))))
    return dumps


def segment_of(cycle, releases):
    segment = 0
    for number, release in enumerate(releases):
        if cycle >= release:
            segment = number
    return segment


def differences(expected, seen):
    out = []
    for index, (pair_e, pair_s) in enumerate(zip(expected.acc, seen.acc)):
        if pair_e != pair_s:
            out.append(f"acc{index} expected {pair_e} seen {pair_s}")
    for name in FIELDS:
        value_e, value_s = getattr(expected, name), getattr(seen, name)
        if value_e != value_s:
            out.append(f"{name} expected {value_e} seen {value_s}")
    return out


def hardware_dumps(directory, expected):
    """Logged dumps grouped by (reset segment, channel)."""
    releases = [segment.release for segment in expected.segments]
    grouped = {}
    for cycle, channel, record in read_dumps(directory):
        grouped.setdefault((segment_of(cycle, releases), channel), []).append(record)
    return grouped


def compare(directory, expected=None, channels=None, report=print, max_report=40):
    """Dump by dump per channel and reset segment. Returns (dumps compared, mismatches, expected replay)."""
    expected = expected or replay_of(directory)
    grouped = hardware_dumps(directory, expected)
    compared = 0
    mismatches = 0
    for number, segment in enumerate(expected.segments):
        for problem in segment.problems:
            mismatches += 1
            report(f"segment {number}: {problem}")
        for channel, result in segment.channels.items():
            if channels is not None and channel not in channels:
                continue
            model = result.dumps
            seen = grouped.pop((number, channel), [])
            for index, record in enumerate(seen):
                if index >= len(model):
                    mismatches += 1
                    if mismatches <= max_report:
                        report(f"segment {number} channel {channel}: dump {index} at sample {record.sample} "
                               "is not in the model")
                    continue
                compared += 1
                diffs = differences(model[index], record)
                if diffs:
                    mismatches += 1
                    if mismatches <= max_report:
                        report(f"segment {number} channel {channel} dump {index} (model sample {model[index].sample}): "
                               + "; ".join(diffs[:6]))
            for record in model[len(seen):]:
                if record.sample <= segment.end_sample - READ_MARGIN:
                    mismatches += 1
                    if mismatches <= max_report:
                        report(f"segment {number} channel {channel}: model dump at sample {record.sample} never "
                               "reached the loop")
    for (number, channel), records in grouped.items():
        if channels is None or channel in channels:
            mismatches += len(records)
            report(f"segment {number} channel {channel}: {len(records)} dumps from a channel the model never started")
    return compared, mismatches, expected


def pilot_prompts(directory, expected, channels, count):
    """The pilot prompts of the first `count` pilot dumps of each channel in reset period 0, as logged."""
    grouped = hardware_dumps(directory, expected)
    prompts = {}
    for channel in channels:
        records = [r for r in grouped.get((0, channel), []) if r.pilot_done][:count]
        if len(records) < count:
            raise ValueError(f"channel {channel} reached the loop with {len(records)} pilot dumps, {count} needed")
        prompts[channel] = [complex(*r.acc[defs.NUM_ACC - 1]) for r in records]
    return prompts


def model_prompts(expected, channels, count):
    """The same from a replay."""
    prompts = {}
    for channel in channels:
        records = [r for r in expected.segments[0].channels[channel].dumps if r.pilot_done][:count]
        if len(records) < count:
            raise ValueError(f"the model has {len(records)} pilot dumps of channel {channel}, {count} needed")
        prompts[channel] = [complex(*r.acc[defs.NUM_ACC - 1]) for r in records]
    return prompts


def without_notches(directory, expected, channels):
    """Pilot dumps of channels in reset period 0, rerun by the model with every notch left off."""
    from jndmodel.codes import CodeCache, TimedMemory
    from jndmodel.engine import ChannelSim
    from jndmodel.top import case_inputs, read_params, segment_samples

    params = read_params(str(Path(directory) / "params.txt"))
    num_inputs, phases, fes = case_inputs(str(directory), params)
    segment = expected.segments[0]
    host = segment.host
    samples, _, _, _ = segment_samples(fes, phases, segment.release, segment.end_sample, host.cond,
                                       host.blanker_writes, None)
    memory = TimedMemory(host.memory_log)
    dumps = {}
    for channel in channels:
        commands = [command for command, _ in host.commands.get(channel, [])]
        result = ChannelSim(channel, samples, memory, CodeCache(), num_inputs=num_inputs).run(segment.end_sample,
                                                                                              commands)
        dumps[channel] = [d for d in result.dumps if d.pilot_done]
    return dumps


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_dumps.py DIR")
    compared, mismatches, _ = compare(Path(sys.argv[1]))
    print(f"dumps: {compared} compared, {mismatches} mismatches")
    return 1 if mismatches or not compared else 0


if __name__ == "__main__":
    sys.exit(main())
