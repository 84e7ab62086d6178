#!/usr/bin/env python3
"""Compares the conditioning bench's outputs with the project model's conditioning."""

import argparse
import sys
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from jndmodel.cond import CondSetting, FeInput, condition  # noqa: E402

# A value shown during sample s applies from sample period s + 2 on
APPLY_DELAY = 2
# tb_cond runs jnd_cond with its default OUT_DELAY
BENCH_DELAY = 4


def read_segments(path):
    segments = []
    current = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "R":
            current = {"periods": {}, "settings": [], "outputs": {}}
            segments.append(current)
        elif current is None:
            raise SystemExit(f"{path}:{number}: data before the first reset")
        elif parts[0] == "P":
            current["periods"][int(parts[1])] = (parts[2], int(parts[3]), int(parts[4]))
        elif parts[0] == "S":
            current["settings"].append((int(parts[1]), int(parts[2]), int(parts[3])))
        elif parts[0] == "O":
            current["outputs"][int(parts[1])] = (int(parts[2]), int(parts[3]), int(parts[4]))
        else:
            raise SystemExit(f"{path}:{number}: cannot read {line!r}")
    return segments


def check_segment(index, segment):
    periods = segment["periods"]
    count = max(periods) + 1 if periods else 0
    if sorted(periods) != list(range(count)):
        raise SystemExit(f"segment {index}: sample periods are not contiguous")
    kinds = np.array([ord(periods[p][0]) for p in range(count)], dtype=np.uint8)
    values_i = np.array([periods[p][1] for p in range(count)], dtype=np.int64)
    values_q = np.array([periods[p][2] for p in range(count)], dtype=np.int64)
    fe = FeInput(kinds, values_i, values_q)
    settings = [CondSetting(sample + APPLY_DELAY, ctrl, rate) for sample, ctrl, rate in segment["settings"]]
    out_i, out_q, blank = condition(fe, settings, count)

    mismatches = 0
    compared = 0
    for sample, (dut_i, dut_q, dut_blank) in sorted(segment["outputs"].items()):
        period = sample - BENCH_DELAY
        if period < 0:
            want = (0, 0, 1)
        elif period < count:
            want = (int(out_i[period]), int(out_q[period]), int(blank[period]))
        else:
            continue
        compared += 1
        if (dut_i, dut_q, dut_blank) != want:
            mismatches += 1
            if mismatches <= 10:
                print(f"segment {index} sample {sample}: design {dut_i},{dut_q} blank {dut_blank}, "
                      f"model {want[0]},{want[1]} blank {want[2]}")
    return compared, mismatches


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="file written by tb_cond with +cond_dump=FILE")
    args = parser.parse_args()
    segments = read_segments(args.dump)
    total = 0
    failed = 0
    for index, segment in enumerate(segments):
        compared, mismatches = check_segment(index, segment)
        print(f"segment {index}: {compared} samples compared, {mismatches} differ")
        total += compared
        failed += mismatches
    if total < 1000:
        print(f"only {total} samples compared")
        return 1
    if failed:
        print(f"TEST FAILED: {failed} of {total} samples differ from the model")
        return 1
    print(f"{total} samples match the model")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
