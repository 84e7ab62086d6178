#!/usr/bin/env python3
"""Runs the tests of dv/tests.list in parallel and reports each one.

Each line of the list is ``name | command``, optionally followed by
``| timeout=SECONDS`` to change the wall-clock limit of 900 s and by
``| tags=TAG[,TAG]``. The command runs from the repository root under bash with
BUILD set to the build folder. A test passes when its command exits 0. Its
output goes to BUILD/tests/<name>.log.

Tags place a test:

* ``figures`` runs the test only where --figures is given (make figures), and
  the coverage pass leaves it out.
* ``four_state`` keeps the test in the default simulator in CI even where the
  coverage pass runs it under Verilator (--leave-covered).
* ``build`` marks a step that only builds a bench. It takes one of the
  --build-jobs slots instead of a --jobs slot, and it is logged but neither
  passes nor fails, since the test that uses the build fails if it is broken.

``| after=NAME`` holds a test back until NAME has ended and every simulator
build that NAME wrote into its note (SIM_BUILD_NOTE, one folder a line) is
complete. Once no build step is left to run, the test starts anyway and builds
what it lacks within its own limit.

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
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

DEFAULT_TIMEOUT = 900.0
OPTION_FIELD = re.compile(r"\|\s*(?P<key>timeout|tags|after)\s*=\s*(?P<value>[^|]*?)\s*$")
TIMEOUT_VALUE = re.compile(r"^\d+(?:\.\d+)?$")
TAG_NAMES = {"figures", "four_state", "build"}
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")

# Coverage runs are named after their test with this suffix, and a test that
# only sets SIM=verilator on another picked test runs as that test
COVERAGE_SUFFIX = "_coverage"
VERILATOR_COPY = "SIM=verilator "

# Ways in which a bench command asks for a random initial state
RANDOM_START_COMMAND = re.compile(r"--two-state\b|\b(?:TWO_STATE|RANDOM_INIT)=")
TOP_CASE_COMMAND = re.compile(r"(?:dv/tb/run_case\.sh\s+|dv/tests/cases/)(\w+)")
RANDOM_START_CASE = re.compile(r"\btwo_state\b")
ROOT = Path(__file__).resolve().parents[1]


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
        tags = set()
        after = None
        seen = set()
        while match := OPTION_FIELD.search(command):
            key, value = match.group("key"), match.group("value")
            if key in seen:
                raise ListError(f"{path}:{number}: '{key}' given twice")
            seen.add(key)
            if key == "timeout":
                if not TIMEOUT_VALUE.match(value):
                    raise ListError(f"{path}:{number}: bad timeout '{value}'")
                timeout = float(value)
            elif key == "after":
                if not NAME_PATTERN.match(value):
                    raise ListError(f"{path}:{number}: bad test name '{value}' after 'after='")
                after = value
            else:
                tags = {tag.strip() for tag in value.split(",") if tag.strip()}
                unknown = tags - TAG_NAMES
                if unknown:
                    raise ListError(f"{path}:{number}: unknown tag '{sorted(unknown)[0]}'")
            command = command[: match.start()].strip()
        if not NAME_PATTERN.match(name):
            raise ListError(f"{path}:{number}: bad test name '{name}'")
        if not command:
            raise ListError(f"{path}:{number}: test '{name}' has no command")
        if name in names:
            raise ListError(f"{path}:{number}: test '{name}' is listed twice")
        names.add(name)
        tests.append({"name": name, "command": command, "timeout": timeout, "tags": tags,
                      "after": after})
    for test in tests:
        if test["after"] and test["after"] not in names:
            raise ListError(f"{path}: test '{test['name']}' waits for '{test['after']}', "
                            "which is not in the list")
    return tests


def coverage_tests(tests, expression):
    """The tests that a coverage pass with this filter runs, and the copies it runs as another test."""
    pattern = re.compile(expression)
    picked = [test for test in tests
              if pattern.search(test["name"]) and "figures" not in test["tags"]]
    commands = {test["command"]: test["name"] for test in picked}
    runs = []
    copies = {}
    for test in picked:
        command = test["command"]
        original = commands.get(command[len(VERILATOR_COPY):]) if command.startswith(VERILATOR_COPY) else None
        if original:
            copies[test["name"]] = original
        else:
            runs.append(test)
    return runs, copies


def random_start(test):
    """True when the test starts the design from a random initial state in the default simulator."""
    command = test["command"]
    if command.startswith(VERILATOR_COPY):
        return False
    if RANDOM_START_COMMAND.search(command):
        return True

    # A top-level case sets two_state in its definition
    match = TOP_CASE_COMMAND.search(command)
    if match:
        definition = ROOT / "dv" / "tests" / "cases" / f"{match.group(1)}.py"
        return definition.exists() and bool(RANDOM_START_CASE.search(definition.read_text()))

    # A make target shows it in its recipe
    words = shlex.split(command)
    if words and words[0] == "make":
        recipe = subprocess.run(["make", "-n", "--no-print-directory", *words[1:]], cwd=ROOT,
                                capture_output=True, text=True, env=test_environment(ROOT / "build"))
        if recipe.returncode:
            raise ListError(f"test '{test['name']}': make -n failed: {recipe.stderr.strip()[:200]}")
        return bool(RANDOM_START_COMMAND.search(recipe.stdout))
    return False


def left_to_coverage(tests, expression):
    """Names of the tests that CI runs only as a coverage run under Verilator."""
    runs, copies = coverage_tests(tests, expression)
    names = set(copies)
    for test in runs:
        if "four_state" not in test["tags"] and not random_start(test):
            names.add(test["name"])
    return names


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
    note = log_dir / f"{test['name']}.builds"
    note.unlink(missing_ok=True)
    env = dict(env, SIM_BUILD_NOTE=str(note))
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


def builds_complete(note):
    if not note.exists():
        return True
    folders = [line.strip() for line in note.read_text().splitlines() if line.strip()]
    return all(Path(f"{folder}.built").exists() for folder in folders)


def run_all(tests, jobs, build_jobs, build, log_dir, env):
    """Runs the tests in list order within their slots, and yields each result as it ends."""
    limits = {"build": max(1, build_jobs), "test": max(1, jobs)}
    pending = list(tests)
    listed = {test["name"] for test in tests}
    ended = set()
    running = {}
    begin = time.monotonic()

    def kind(test):
        return "build" if "build" in test["tags"] else "test"

    def ready(test):
        after = test["after"]
        if not after or after not in listed:
            return True
        if after not in ended:
            return False
        if builds_complete(log_dir / f"{after}.builds"):
            return True
        return not any(kind(other) == "build" for other in pending + list(running.values()))

    with concurrent.futures.ThreadPoolExecutor(max_workers=limits["build"] + limits["test"]) as pool:
        while pending or running:
            busy = {"build": 0, "test": 0}
            for test in running.values():
                busy[kind(test)] += 1
            for test in list(pending):
                if busy[kind(test)] < limits[kind(test)] and ready(test):
                    pending.remove(test)
                    busy[kind(test)] += 1
                    future = pool.submit(run_one, test, build, log_dir, env)
                    future.started = time.monotonic() - begin
                    running[future] = test
            if not running:
                raise RuntimeError("no test can start")
            finished, _ = concurrent.futures.wait(list(running), timeout=2,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                test = running.pop(future)
                ended.add(test["name"])
                result = future.result()
                result["tags"] = test["tags"]
                result["started"] = future.started
                yield result


VERDICT_RANK = {"PASS": 0, "XPASS": 1, "XFAIL": 2, "FAIL": 3}


def read_verdicts(table):
    lines = Path(table).read_text().splitlines() if Path(table).exists() else []
    if not lines or lines[0].split("\t") != ["name", "verdict", "seconds"]:
        raise ListError(f"{table} is missing or has no header line")
    verdicts = {}
    for raw in lines[1:]:
        fields = raw.split("\t")
        if len(fields) != 3 or fields[1] not in VERDICT_RANK:
            raise ListError(f"unparsed line {raw[:80]!r} in {table}")
        verdicts[fields[0]] = fields[1]
    return verdicts


def tally(tests, test_table, coverage_table, coverage_filter):
    """Prints one verdict per test of CI, the worse of its runs in make test and in the coverage pass."""
    try:
        in_test = read_verdicts(test_table)
        in_coverage = read_verdicts(coverage_table)
        covered = left_to_coverage(tests, coverage_filter)
    except (ListError, OSError) as error:
        print(f"FAIL tally: {error}")
        print("0 passed, 1 failed")
        return 1

    # A copy that the coverage pass runs as another test takes that test's verdict
    runs, copies = coverage_tests(tests, coverage_filter)
    coverage_names = {test["name"] for test in runs}
    passed = failed = 0
    expected = []
    for test in tests:
        if "figures" in test["tags"]:
            continue
        name = test["name"]
        verdicts = []
        missing = []
        if name not in covered:
            verdicts.append(in_test.get(name))
            missing += [] if verdicts[-1] else ["make test"]
        run = copies.get(name, name)
        if run in coverage_names:
            verdicts.append(in_coverage.get(run + COVERAGE_SUFFIX))
            missing += [] if verdicts[-1] else ["coverage"]
        verdict = "FAIL" if missing else max(verdicts, key=VERDICT_RANK.get)
        print(f"{verdict} {name}" + (f" (no run in {' or '.join(missing)})" if missing else ""))
        if verdict in ("PASS", "XPASS"):
            passed += 1
        elif verdict == "XFAIL":
            expected.append(name)
        else:
            failed += 1
    print(f"known issues: {len(expected)} (see dv/known_issues.txt)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=1,
                        help="build steps (tagged build) that may run at once")
    parser.add_argument("--filter", help="regular expression on test names")
    parser.add_argument("--exclude", help="regular expression on the names of tests to leave out")
    parser.add_argument("--figures", action="store_true",
                        help="take in the tests tagged figures")
    parser.add_argument("--leave-covered", metavar="COVERAGE_FILTER",
                        help="leave out the tests that a coverage pass with this filter runs under "
                        "Verilator, but for the random-start tests and those tagged four_state")
    parser.add_argument("--print-command", metavar="NAME",
                        help="print the timeout and command of one test and stop")
    parser.add_argument("--tally", nargs=2, metavar=("TEST_RESULTS", "COVERAGE_RESULTS"),
                        help="one verdict per test of CI from the results.tsv of make test and of "
                        "the coverage pass, and stop")
    args = parser.parse_args()

    try:
        tests = parse_test_list(args.list)
        known = parse_known_issues(args.known)
        if args.tally:
            if not args.leave_covered:
                raise ListError("--tally needs the coverage filter (--leave-covered)")
            return tally(tests, *args.tally, args.leave_covered)
        covered = left_to_coverage(tests, args.leave_covered) if args.leave_covered else set()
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
    figures = [test["name"] for test in tests if "figures" in test["tags"]]
    if figures and not args.figures:
        print(f"left out, tagged figures: {', '.join(figures)}")
        tests = [test for test in tests if "figures" not in test["tags"]]
    if covered:
        left = [test["name"] for test in tests if test["name"] in covered]
        print(f"left to the coverage runs under Verilator: {len(left)} tests")
        tests = [test for test in tests if test["name"] not in covered]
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
    steps = []
    for result in run_all(tests, args.jobs, args.build_jobs, build, log_dir, env):
        name = result["name"]
        seconds = f"{result['seconds']:.1f}s"
        if "build" in result["tags"]:
            print(f"BUILD {name} {seconds} (exit {result['status']})", flush=True)
            steps.append(result)
            continue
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
        print(line, flush=True)
        results.append(result)

    if steps:
        with open(log_dir / "builds.tsv", "w") as table:
            table.write("name\tstatus\tstarted\tseconds\n")
            for result in sorted(steps, key=lambda item: item["started"]):
                table.write(f"{result['name']}\t{result['status']}\t{result['started']:.1f}\t"
                            f"{result['seconds']:.1f}\n")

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
