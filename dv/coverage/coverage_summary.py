#!/usr/bin/env python3
"""Line and branch coverage per unit from merged Verilator coverage data."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Units are the folders of rtl/, except the front end, whose modules count apart by
# the first word of their names (jnd_notch_section.v belongs to notch)
SPLIT_FOLDERS = {"front"}

# Point types that Verilator writes for its own measures. Every other type is a
# cover point of the checkers or the testbench.
MEASURE_TYPES = {"line", "branch", "toggle", "expr", "fsm_state", "fsm_arc"}

# Verilator names a module built with other parameters MODULE__ and a suffix
PARAMETER_SET = re.compile(r"__.*$")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION_PLACE = re.compile(r"^(?P<glob>[^:]+)(?::(?P<first>\d+)(?:-(?P<last>\d+))?)?$")


class DataError(Exception):
    pass


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        if "\x02" not in item:
            raise DataError(f"coverage key without a value: {item!r}")
        key, value = item.split("\x02", 1)
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise DataError(f"coverage point without '{key}': {text!r}")
    return fields


def read_points(path):
    points = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = POINT_LINE.match(raw)
        if not match:
            raise DataError(f"{path}:{number}: unparsed line {raw[:80]!r}")
        points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def repository_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return path.as_posix()
    return Path(os.path.normpath(name)).as_posix()


def unit_of(path):
    parts = path.split("/")
    if len(parts) < 3 or parts[0] != "rtl":
        return None
    if parts[1] in SPLIT_FOLDERS:
        return Path(parts[-1]).stem.removeprefix("jnd_").split("_")[0]
    return parts[1]


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if "|" not in line:
            raise DataError(f"{path}:{number}: expected 'place | reason'")
        place, reason = (part.strip() for part in line.split("|", 1))
        match = EXCLUSION_PLACE.match(place)
        if not match or not reason:
            raise DataError(f"{path}:{number}: expected 'path[:line[-line]] | reason'")
        first = int(match.group("first")) if match.group("first") else None
        last = int(match.group("last")) if match.group("last") else first
        rules.append({"glob": match.group("glob"), "first": first, "last": last,
                      "reason": reason, "points": 0})
    return rules


def excluded_by(rules, path, line):
    for rule in rules:
        if not fnmatch.fnmatchcase(path, rule["glob"]):
            continue
        if rule["first"] is None or rule["first"] <= line <= rule["last"]:
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def read_known(path):
    known = {}
    if not path or not Path(path).exists():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if "|" not in line:
            raise DataError(f"{path}:{number}: expected 'name | reason'")
        name, reason = (part.strip() for part in line.split("|", 1))
        if not reason:
            raise DataError(f"{path}:{number}: '{name}' has no reason")
        known[name] = reason
    return known


def read_runs(results, run_data):
    """Verdicts of the coverage runs, with every run that passed but wrote no data failed."""
    runs = []
    lines = Path(results).read_text().splitlines()
    if not lines or lines[0].split("\t") != ["name", "verdict", "seconds"]:
        raise DataError(f"{results}: no header line")
    for number, raw in enumerate(lines[1:], start=2):
        fields = raw.split("\t")
        if len(fields) != 3:
            raise DataError(f"{results}:{number}: unparsed line {raw[:80]!r}")
        name, verdict, _ = fields
        folder = Path(run_data) / name
        written = [path for path in folder.glob("*.dat") if path.stat().st_size > 0] \
            if folder.is_dir() else []
        if verdict in ("PASS", "XPASS") and not written:
            runs.append((name, False, "passed but wrote no coverage data"))
        else:
            log = Path(results).parent / f"{name}.log"
            runs.append((name, verdict in ("PASS", "XPASS"), "" if verdict != "FAIL" else f"log {log}"))
    if not runs:
        raise DataError(f"{results}: no run")
    return runs


def cover_names(covers):
    """One name per cover point: checker module and label, with a count for repeats."""
    names = []
    seen = defaultdict(int)
    for path, line, module, label, count in covers:
        base = f"cover.{module}.{label}"
        seen[base] += 1
        names.append((base if seen[base] == 1 else f"{base}.{seen[base]}", path, line, count))
    return names


class Verdicts:
    """PASS, FAIL, XFAIL and XPASS of named checks, as dv/run_tests.py gives them to tests."""

    def __init__(self, known):
        self.known = known
        self.passed = 0
        self.failed = 0
        self.expected = []

    def judge(self, name, good, detail=""):
        suffix = f" ({detail})" if detail else ""
        if name in self.known:
            if good:
                print(f"XPASS {name}{suffix} (listed in dv/known_issues.txt)")
                self.passed += 1
            else:
                print(f"XFAIL {name}{suffix}")
                self.expected.append(name)
        elif good:
            print(f"PASS {name}{suffix}")
            self.passed += 1
        else:
            print(f"FAIL {name}{suffix}")
            self.failed += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data written by verilator_coverage")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_issues.txt"))
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--runs", help="results.tsv of the coverage runs")
    parser.add_argument("--run-data", help="folder with one data folder per run")
    parser.add_argument("--misses", help="write every missed point to this file")
    args = parser.parse_args()

    try:
        rules = read_exclusions(args.exclusions)
        verdicts = Verdicts(read_known(args.known))
    except (DataError, OSError) as error:
        print(f"coverage: {error}")
        print("0 passed, 1 failed")
        return 2

    # Every run must pass and leave data
    if args.runs:
        try:
            runs = read_runs(args.runs, args.run_data or ".")
        except (DataError, OSError) as error:
            runs = [("coverage_runs", False, str(error))]
        print("Runs:")
        for name, good, detail in runs:
            verdicts.judge(name, good, detail)
        print(f"runs: {verdicts.passed} passed, {verdicts.failed} failed\n")

    try:
        points = read_points(args.data)
        if not points:
            raise DataError(f"{args.data} holds no coverage point")
    except (DataError, OSError) as error:
        verdicts.judge("coverage_data", False, str(error))
        print(f"{verdicts.passed} passed, {verdicts.failed} failed")
        return 1

    # The same source point seen from several instances, parameter sets or
    # benches counts once, as hit when any of them hit it
    folded = defaultdict(int)
    for fields, count in points:
        path = repository_path(fields["f"])
        page = PARAMETER_SET.sub("", fields.get("page", ""))
        key = (path, int(fields["l"]), int(fields.get("n", 0)), fields["t"],
               fields.get("o", ""), page)
        folded[key] += count

    measures = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    covers = []
    misses = []
    for (path, line, column, kind, comment, page), count in sorted(folded.items()):
        if kind not in MEASURE_TYPES:
            module = page.split("/", 1)[1] if "/" in page else Path(path).stem
            covers.append((path, line, module, comment or f"line{line}", count))
            continue
        if kind not in ("line", "branch"):
            continue
        unit = unit_of(path)
        if unit is None or not path.endswith(".v"):
            continue
        rule = excluded_by(rules, path, line)
        if rule:
            rule["points"] += 1
            continue
        tally = measures[unit][kind]
        tally[1] += 1
        if count > 0:
            tally[0] += 1
        else:
            misses.append(f"{path}:{line}:{column} {kind} {comment}")

    print(f"{'Unit':<12} {'Line':>20} {'Branch':>20}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    below = []
    for unit in sorted(measures):
        cells = []
        for kind in ("line", "branch"):
            hit, total = measures[unit][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{percent(hit, total):6.1f}% {hit:5d}/{total:<5d}")
            if total and percent(hit, total) < args.threshold:
                below.append(f"{unit} {kind}")
        print(f"{unit:<12} {cells[0]:>20} {cells[1]:>20}")
    cells = [f"{percent(*totals[kind]):6.1f}% {totals[kind][0]:5d}/{totals[kind][1]:<5d}"
             for kind in ("line", "branch")]
    print(f"{'total':<12} {cells[0]:>20} {cells[1]:>20}")
    if below:
        print("Units below the threshold: " + ", ".join(below))

    print("\nExclusions:")
    for rule in rules:
        place = rule["glob"]
        if rule["first"] is not None:
            place += f":{rule['first']}" + (f"-{rule['last']}" if rule["last"] != rule["first"] else "")
        print(f"  {place}: {rule['points']} points, {rule['reason']}")

    # Verilator gives a continuous assignment no line point, so a file of instances
    # and assignments has none, and neither has a file that no bench builds
    seen = {key[0] for key in folded}
    silent = [path.relative_to(ROOT).as_posix() for path in sorted((ROOT / "rtl").rglob("*.v"))]
    silent = [path for path in silent
              if path not in seen and unit_of(path) and not excluded_by(rules, path, 0)]
    if silent:
        print("\nFiles without a line or branch point: " + ", ".join(silent))

    if args.misses:
        Path(args.misses).write_text("".join(f"{miss}\n" for miss in misses))
        print(f"\n{len(misses)} missed line and branch points listed in {args.misses}")

    # Checks: the two totals, every cover point and every exclusion
    print("\nChecks:")
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        value = percent(hit, total)
        verdicts.judge(f"coverage_{kind}_total", total > 0 and value >= args.threshold,
                       f"{value:.1f}% of {total} points against {args.threshold:.0f}%")
    for name, path, line, count in cover_names(covers):
        verdicts.judge(name, count > 0, f"{path}:{line}, hit {count} times")
    for rule in rules:
        verdicts.judge(f"coverage_exclusion.{rule['glob']}", rule["points"] > 0,
                       f"{rule['points']} points")

    print(f"known issues: {len(verdicts.expected)} (see dv/known_issues.txt)")
    print(f"{verdicts.passed} passed, {verdicts.failed} failed")
    return 1 if verdicts.failed else 0


if __name__ == "__main__":
    sys.exit(main())
