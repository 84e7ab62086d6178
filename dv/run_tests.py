#!/usr/bin/env python3
"""Runs the tests of dv/tests.list in parallel and reports each one.

Each line of the list is ``name | command``, optionally followed by
``| timeout=SECONDS`` to change the wall-clock limit of 900 s. The command runs
from the repository root under bash with BUILD set to the build folder. A test
passes when its command exits 0. Its output goes to BUILD/tests/<name>.log.

RTL_DIR, when set in the environment, names the RTL root that the tests must
compile instead of rtl/ (the mutant runs point it at a changed copy), so every
command has to take its sources through $RTL_DIR or make's RTL_DIR.

Tests named in dv/known_issues.txt (``name | reason``) that fail are reported
as XFAIL and counted neither as passed nor as failed. Those that pass are
reported as XPASS and counted as passed.
"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

DEFAULT_TIMEOUT = 900.0
TIMEOUT_FIELD = re.compile(r"\|\s*timeout\s*=\s*(\d+(?:\.\d+)?)\s*$")
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")


class ListError(Exception):
    pass


def parse_test_list(path):
    tests = []
    names = set()
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if "|" not in line:
            raise ListError(f"{path}:{number}: expected 'name | command'")
        name, command = (part.strip() for part in line.split("|", 1))
        timeout = DEFAULT_TIMEOUT
        match = TIMEOUT_FIELD.search(command)
        if match:
            timeout = float(match.group(1))
            command = command[: match.start()].strip()
        if not NAME_PATTERN.match(name):
            raise ListError(f"{path}:{number}: bad test name '{name}'")
        if not command:
            raise ListError(f"{path}:{number}: test '{name}' has no command")
        if name in names:
            raise ListError(f"{path}:{number}: test '{name}' is listed twice")
        names.add(name)
        tests.append({"name": name, "command": command, "timeout": timeout})
    return tests


def parse_known_issues(path):
    known = {}
    if not path or not Path(path).exists():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if "|" not in line:
            raise ListError(f"{path}:{number}: expected 'name | reason'")
        name, reason = (part.strip() for part in line.split("|", 1))
        if not reason:
            raise ListError(f"{path}:{number}: '{name}' has no reason")
        known[name] = reason
    return known


def longest_first(tests, results, name_of=lambda test: test["name"]):
    """Tests in falling order of their times in an earlier run, those without one first."""
    seconds = {}
    path = Path(results)
    if path.exists():
        for raw in path.read_text().splitlines()[1:]:
            fields = raw.split("\t")
            if len(fields) == 3:
                try:
                    seconds[fields[0]] = float(fields[2])
                except ValueError:
                    pass
    return sorted(tests, key=lambda test: -seconds.get(name_of(test), float("inf")))


def test_environment(build):
    env = dict(os.environ)
    # A make above us must not hand its job server to the tests' own makes
    for variable in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(variable, None)
    env["BUILD"] = str(build)
    return env


def run_one(test, build, log_dir, env):
    log_path = log_dir / f"{test['name']}.log"
    start = time.monotonic()
    timed_out = False
    with open(log_path, "w") as log:
        log.write(f"# {test['command']}\n")
        log.flush()
        process = subprocess.Popen(
            ["bash", "-c", test["command"]],
            stdout=log,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=test["timeout"])
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
            status = process.wait()
            log.write(f"\n# wall-clock limit of {test['timeout']:.0f} s reached\n")
    elapsed = time.monotonic() - start
    return {"name": test["name"], "passed": status == 0 and not timed_out,
            "timed_out": timed_out, "status": status, "seconds": elapsed,
            "log": log_path}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--filter", help="regular expression on test names")
    parser.add_argument("--exclude", help="regular expression on the names of tests to leave out")
    parser.add_argument("--print-command", metavar="NAME",
                        help="print the timeout and command of one test and stop")
    args = parser.parse_args()

    try:
        tests = parse_test_list(args.list)
        known = parse_known_issues(args.known)
    except (ListError, OSError) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    if args.print_command:
        for test in tests:
            if test["name"] == args.print_command:
                print(f"{test['timeout']:.0f}\t{test['command']}")
                return 0
        print(f"error: no test named {args.print_command}", file=sys.stderr)
        return 1

    if args.filter:
        pattern = re.compile(args.filter)
        tests = [test for test in tests if pattern.search(test["name"])]
    if args.exclude:
        pattern = re.compile(args.exclude)
        tests = [test for test in tests if not pattern.search(test["name"])]
    if not tests:
        where = f" matching '{args.filter}'" if args.filter else ""
        print(f"error: no tests{where} in {args.list}")
        print("0 passed, 1 failed")
        return 1

    build = Path(args.build).resolve()
    log_dir = build / "tests"
    log_dir.mkdir(parents=True, exist_ok=True)
    env = test_environment(build)

    results = []
    print_lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, build, log_dir, env) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            name = result["name"]
            seconds = f"{result['seconds']:.1f}s"
            if name in known:
                if result["passed"]:
                    result["verdict"] = "XPASS"
                    line = f"XPASS {name} {seconds} (listed in dv/known_issues.txt)"
                else:
                    result["verdict"] = "XFAIL"
                    line = f"XFAIL {name} {seconds}"
            elif result["passed"]:
                result["verdict"] = "PASS"
                line = f"PASS {name} {seconds}"
            else:
                result["verdict"] = "FAIL"
                reason = "wall-clock limit" if result["timed_out"] else f"exit {result['status']}"
                line = f"FAIL {name} {seconds} ({reason}, log {result['log']})"
            with print_lock:
                print(line, flush=True)
            results.append(result)

    with open(log_dir / "results.tsv", "w") as table:
        table.write("name\tverdict\tseconds\n")
        for result in sorted(results, key=lambda item: item["name"]):
            table.write(f"{result['name']}\t{result['verdict']}\t{result['seconds']:.1f}\n")

    passed = sum(1 for result in results if result["verdict"] in ("PASS", "XPASS"))
    failed = sum(1 for result in results if result["verdict"] == "FAIL")
    expected_failures = [result["name"] for result in results if result["verdict"] == "XFAIL"]
    print(f"known issues: {len(expected_failures)} (see dv/known_issues.txt)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
