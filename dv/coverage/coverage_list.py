#!/usr/bin/env python3
"""Writes the test list of a coverage run from dv/tests.list."""

import argparse
import re
import shlex
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from run_tests import ListError, longest_first, parse_test_list  # noqa: E402

BUILD_TIMEOUT = 1800
VERILATOR_COPY = "SIM=verilator "

# Tests left out of the build pass, which build within their own run
BUILD_IN_RUN = {
    # Feeds the simulation through named pipes and waits on them, so it hangs
    # when the simulation stops after its build
    "loop_jitter",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--filter", required=True, help="regular expression on test names")
    parser.add_argument("--data", required=True, help="folder that gets one data folder per run")
    parser.add_argument("--build-only", action="store_true",
                        help="list the build pass, which only builds every bench")
    parser.add_argument("--order", metavar="RESULTS",
                        help="results.tsv of make test, to start the longest runs first")
    args = parser.parse_args()

    try:
        tests = parse_test_list(args.list)
    except (ListError, OSError) as error:
        print(f"coverage list: {error}", file=sys.stderr)
        return 1
    pattern = re.compile(args.filter)
    picked = [test for test in tests if pattern.search(test["name"])]

    # A copy that only runs another picked test under Verilator is that test's
    # run here, so it is left out
    commands = {test["command"] for test in picked}
    picked = [test for test in picked
              if not (test["command"].startswith(VERILATOR_COPY)
                      and test["command"][len(VERILATOR_COPY):] in commands)]
    if not picked:
        print(f"coverage list: no test of {args.list} matches '{args.filter}'", file=sys.stderr)
        return 1

    # Top-level cases first. They share a few large builds, so these start
    # early and the long runs do not end up last. With the times of make test
    # the runs start longest first.
    picked.sort(key=lambda test: not test["name"].startswith("top_"))
    if args.order and not args.build_only:
        picked = longest_first(picked, args.order)

    # Each run gets a data folder of its own, so that a run that wrote nothing
    # can be told apart. The suffix keeps the names apart from the tests of
    # make test in dv/known_issues.txt. The build pass goes ahead of the runs,
    # so that a test's wall-clock limit covers its run and not the build of
    # its bench, and it has a limit of its own.
    data = Path(args.data).resolve()
    print("# name | command | timeout, written by dv/coverage/coverage_list.py")
    for test in picked:
        if args.build_only:
            if test["name"] in BUILD_IN_RUN:
                continue
            name = f"{test['name']}_build"
            folder = shlex.quote(str(data / "build_pass"))
            print(f"{name} | export SIM_BUILD_ONLY=1 SIM_COVERAGE_DIR={folder}; "
                  f"{test['command']} | timeout={BUILD_TIMEOUT}")
        else:
            name = f"{test['name']}_coverage"
            folder = shlex.quote(str(data / name))
            print(f"{name} | export SIM_COVERAGE_DIR={folder}; {test['command']} "
                  f"| timeout={test['timeout']:.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
