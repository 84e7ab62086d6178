#!/usr/bin/env python3
"""Writes the test list of a coverage run from dv/tests.list."""

import argparse
import shlex
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from run_tests import COVERAGE_SUFFIX, ListError, coverage_tests, longest_first, parse_test_list  # noqa: E402

BUILD_TIMEOUT = 1800

# Tests left out of the build pass, which build within their own run
BUILD_IN_RUN = {
    # Feeds the simulation through named pipes and waits on them, so it hangs
    # when the simulation stops after its build
    "loop_jitter",
    "loop_dd_bandwidth",
    "loop_dd_envelope",
    "loop_dd_envelope_sweep",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--filter", required=True, help="regular expression on test names")
    parser.add_argument("--data", required=True, help="folder that gets one data folder per run")
    parser.add_argument("--build-only", action="store_true",
                        help="list the build steps alone, which only build every bench")
    parser.add_argument("--with-builds", action="store_true",
                        help="list the build steps and the runs, each run after its build")
    parser.add_argument("--order", metavar="RESULTS",
                        help="results.tsv of make test, to start the longest runs first")
    args = parser.parse_args()

    try:
        tests = parse_test_list(args.list)
    except (ListError, OSError) as error:
        print(f"coverage list: {error}", file=sys.stderr)
        return 1
    # A copy that only runs another picked test under Verilator is that test's
    # run here, and a test tagged figures stays out
    picked, _ = coverage_tests(tests, args.filter)
    if not picked:
        print(f"coverage list: no test of {args.list} matches '{args.filter}'", file=sys.stderr)
        return 1

    # Top-level cases first. They share a few large builds, so these start
    # early and the long runs do not end up last. With the times of make test
    # the runs start longest first.
    picked.sort(key=lambda test: not test["name"].startswith("top_"))
    if args.order:
        picked = longest_first(picked, args.order)

    # Each run gets a data folder of its own, so that a run that wrote nothing
    # can be told apart. The suffix keeps the names apart from the tests of
    # make test in dv/known_issues.txt. A run waits for its build step, so
    # that its wall-clock limit covers the run and not the build of its bench,
    # and the build step has a limit of its own.
    data = Path(args.data).resolve()
    print("# name | command | timeout | tags or after, written by dv/coverage/coverage_list.py")
    built = set()
    if args.build_only or args.with_builds:
        folder = shlex.quote(str(data / "build_pass"))
        for test in picked:
            if test["name"] in BUILD_IN_RUN:
                continue
            built.add(test["name"])
            print(f"{test['name']}_build | export SIM_BUILD_ONLY=1 SIM_COVERAGE_DIR={folder}; "
                  f"{test['command']} | timeout={BUILD_TIMEOUT} | tags=build")
    if args.build_only:
        return 0
    for test in picked:
        name = test["name"] + COVERAGE_SUFFIX
        folder = shlex.quote(str(data / name))
        after = f" | after={test['name']}_build" if test["name"] in built else ""
        print(f"{name} | export SIM_COVERAGE_DIR={folder}; {test['command']} "
              f"| timeout={test['timeout']:.0f}{after}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
