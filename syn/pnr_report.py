#!/usr/bin/env python3
"""Sign-off table of the laid-out units, from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise Missing(f"{path} has no {key}")
    return data[key]


def read_unit(work, unit):
    base = Path("asap7") / f"jundiai_{unit}" / "base"
    logs = work / unit / "logs" / base
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    row = {
        "cells": metric(finish, "finish__design__instance__count__stdcell", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
    }

    # Slack per corner, unrouted nets and the reset check
    signoff_path = work / unit / "reports" / base / "6_signoff.rpt"
    if not signoff_path.is_file():
        raise Missing(f"{signoff_path} is missing")
    for line in signoff_path.read_text().splitlines():
        match = re.fullmatch(r"slack (\w+) (setup|hold) worst (\S+) total (\S+)", line)
        if match:
            corner, check, worst, total = match.groups()
            row[(corner, check)] = (float(worst), float(total))
            continue
        match = re.fullmatch(r"(unrouted|reset_paths) (\d+)", line)
        if match:
            row[match.group(1)] = int(match.group(2))
            continue
        raise Missing(f"{signoff_path}: cannot read '{line}'")
    for key in [(c, k) for c in CORNERS for k in CHECKS] + ["unrouted", "reset_paths"]:
        if key not in row:
            raise Missing(f"{signoff_path} has no {key}")

    # Equivalence and run times
    for name, path in (("lec", work / unit / "lec" / "verdict"),
                       ("pnr_seconds", work / unit / "run_seconds"),
                       ("lec_seconds", work / unit / "lec" / "run_seconds")):
        if not path.is_file():
            raise Missing(f"{path} is missing")
        row[name] = path.read_text().strip()
    return row


def faults(row):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = row[(corner, check)]
            if worst < 0 or total < 0:
                found.append(f"{check} slack at {corner}")
    if row["unrouted"]:
        found.append("unrouted nets")
    if row["drc"]:
        found.append("DRC violations")
    if row["reset_paths"] == 0:
        found.append("reset port untimed")
    if row["lec"] != "pass":
        found.append("equivalence")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="folder of the unit runs")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ["unit", "cells", "area um2", "macros"]
    columns += [f"{check} {corner} worst/TNS ps" for corner in CORNERS for check in CHECKS]
    columns += ["unrouted", "DRC", "equivalence", "run s", "result"]
    print(" | ".join(columns))
    failed = 0
    for unit in args.units:
        try:
            row = read_unit(args.work, unit)
        except (Missing, ValueError) as error:
            print(f"{unit} | FAIL: {error}")
            failed += 1
            continue
        found = faults(row)
        failed += bool(found)
        cells = [unit, str(row["cells"]), f"{row['area']:.0f}", str(row["macros"])]
        cells += [f"{row[(c, k)][0]:.1f}/{row[(c, k)][1]:.1f}" for c in CORNERS for k in CHECKS]
        cells += [str(row["unrouted"]), str(row["drc"]), row["lec"],
                  f"{row['pnr_seconds']}+{row['lec_seconds']}",
                  "FAIL: " + ", ".join(found) if found else "PASS"]
        print(" | ".join(cells))
    print(f"{len(args.units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
