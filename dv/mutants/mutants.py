#!/usr/bin/env python3
"""Mutant table tool: finds mutable lines, adds drawn rows, applies and runs them.

The table dv/mutants/mutants.tsv has one row per mutant: id, unit, class
(control or datapath), file (relative to the RTL root), line, old text, new
text and the test that must catch it. Rows are only ever added by draw.sh.

Rows that dv/mutants/verdicts.tsv marks equivalent are not run against their
test. Their proof jobs in dv/mutants/proofs run instead, and only a PASS
counts.
"""

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
RTL = REPO / "rtl"
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
VERDICTS = REPO / "dv" / "mutants" / "verdicts.tsv"
RENAMES = REPO / "dv" / "mutants" / "renames.tsv"
PROOFS = REPO / "dv" / "mutants" / "proofs"
PROOF_TIMEOUT = 600.0
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]
BUILD_FAILED_MARK = "SIM BUILD FAILED"

# Lines that declare or only steer elaboration are never mutated
SKIPPED_LINE = re.compile(
    r"^\s*(`|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|logic\b|integer\b|"
    r"genvar\b|localparam\b|parameter\b|function\b|endfunction\b|task\b|endtask\b|"
    r"for\s*\(|\$|\)|\.|end\b|else\s*$|begin\b|generate\b|endgenerate\b)"
)
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_n\w*\s*\)")
NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:+\- ]+<=[^=].*;\s*$")
NUMBER = re.compile(r"(\d+)'([dh])([0-9a-fA-F_]+)|\b(\d+)\b")


def code_mask(text):
    """Marks the characters that lie outside strings and square brackets."""
    mask = []
    depth = 0
    in_string = False
    for char in text:
        if in_string:
            mask.append(False)
            if char == '"':
                in_string = False
            continue
        if char == '"':
            in_string = True
            mask.append(False)
        elif char == "[":
            depth += 1
            mask.append(False)
        elif char == "]":
            depth = max(0, depth - 1)
            mask.append(False)
        else:
            mask.append(depth == 0)
    return mask


def find_token(code, mask, token, before_not="", after_not=""):
    """Offsets of token where the characters around it are not in the given sets."""
    found = []
    start = 0
    while True:
        index = code.find(token, start)
        if index < 0:
            return found
        start = index + 1
        end = index + len(token)
        if not all(mask[index:end]):
            continue
        if index > 0 and code[index - 1] in before_not:
            continue
        if end < len(code) and code[end] in after_not:
            continue
        found.append(index)


def previous_char(code, index):
    stripped = code[:index].rstrip()
    return stripped[-1] if stripped else ""


def binary_only(code, offsets):
    """Keeps operators that follow an operand, which drops unary uses."""
    return [index for index in offsets
            if previous_char(code, index) not in "(=,{?:&|^~!<>+-*/%" and previous_char(code, index)]


def is_assignment_lhs(code, index):
    """True where '<=' at index is a nonblocking assignment."""
    head = code[:index]
    return "(" not in head and "?" not in head


def replace_at(code, index, length, new):
    return code[:index] + new + code[index + length:]


def matching_paren(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def mutations(code, in_reset_branch):
    """All faults of the fixed operator list that apply to one line of code."""
    mask = code_mask(code)
    found = {"control": [], "datapath": []}

    def add(kind, name, index, length, new):
        found[kind].append((name, replace_at(code, index, length, new)))

    # Control: compares, conditions and resets
    for index in find_token(code, mask, "==", before_not="=!<>", after_not="="):
        add("control", "eq_to_ne", index, 2, "!=")
    for index in find_token(code, mask, "!=", after_not="="):
        add("control", "ne_to_eq", index, 2, "==")
    for index in find_token(code, mask, "<", before_not="<", after_not="<=-"):
        add("control", "lt_to_le", index, 1, "<=")
    for index in find_token(code, mask, ">", before_not=">-=", after_not=">="):
        add("control", "gt_to_ge", index, 1, ">=")
    for index in find_token(code, mask, ">=", before_not=">"):
        add("control", "ge_to_gt", index, 2, ">")
    for index in find_token(code, mask, "<=", before_not="<"):
        if not is_assignment_lhs(code, index):
            add("control", "le_to_lt", index, 2, "<")
    for index in find_token(code, mask, "&&"):
        add("control", "and_to_or", index, 2, "||")
    for index in find_token(code, mask, "||"):
        add("control", "or_to_and", index, 2, "&&")
    condition = re.search(r"\bif\s*\(", code)
    if condition and mask[condition.end() - 1]:
        open_index = condition.end() - 1
        close_index = matching_paren(code, open_index)
        if close_index > 0:
            inner = code[open_index + 1:close_index]
            found["control"].append(("invert_condition",
                                     code[:open_index + 1] + "!(" + inner + ")" + code[close_index:]))
    if in_reset_branch and NONBLOCKING.match(code):
        found["control"].append(("drop_reset_assign", ";"))
    for match in re.finditer(r"(==|!=|>=|<=|<|>)\s*(" + NUMBER.pattern + ")", code):
        if not mask[match.start()]:
            continue
        operator_end = match.start() + len(match.group(1))
        if match.start() > 0 and code[match.start() - 1] in "<>=!":
            continue
        if code[operator_end:operator_end + 1] in ("<", ">"):
            continue
        if match.group(1) == "<=" and is_assignment_lhs(code, match.start()):
            continue
        number = NUMBER.fullmatch(match.group(2))
        if number.group(4) is not None:
            value = int(number.group(4))
            new_number = str(value + 1)
        else:
            width = int(number.group(1))
            base = 10 if number.group(2) == "d" else 16
            value = int(number.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            new_number = f"{width}'d{value}"
        found["control"].append(("compare_off_by_one",
                                 code[:match.start(2)] + new_number + code[match.end(2):]))

    # Datapath: arithmetic, bitwise logic and constants
    for index in binary_only(code, find_token(code, mask, "+", before_not="+", after_not="+:=")):
        add("datapath", "add_to_sub", index, 1, "-")
    for index in binary_only(code, find_token(code, mask, "-", before_not="-", after_not="-:=>")):
        add("datapath", "sub_to_add", index, 1, "+")
    for index in binary_only(code, find_token(code, mask, "&", before_not="&", after_not="&=")):
        add("datapath", "and_to_or_bitwise", index, 1, "|")
    for index in binary_only(code, find_token(code, mask, "|", before_not="|", after_not="|=")):
        add("datapath", "or_to_and_bitwise", index, 1, "&")
    for index in binary_only(code, find_token(code, mask, "^", before_not="~", after_not="~=")):
        add("datapath", "xor_to_or", index, 1, "|")
    for index in find_token(code, mask, "1'b0"):
        add("datapath", "constant_0_to_1", index, 4, "1'b1")
    for index in find_token(code, mask, "1'b1"):
        add("datapath", "constant_1_to_0", index, 4, "1'b0")
    return found


def split_comment(text):
    mask = code_mask(text)
    for index in range(len(text) - 1):
        if text[index:index + 2] == "//" and mask[index]:
            return text[:index].rstrip(), text[index:]
    return text.rstrip(), ""


def mutable_lines(path):
    """Yields (line number, code, mutations) for the lines that can be mutated."""
    in_block_comment = False
    in_reset_branch = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in text:
            before, after = text.split("/*", 1)
            if "*/" not in after:
                in_block_comment = True
            text = before
        code, _ = split_comment(text)
        if RESET_BRANCH.search(code):
            in_reset_branch = True
        elif re.search(r"\belse\b", code) or re.match(r"^\s*always\b", code):
            in_reset_branch = False
        if not code.strip() or SKIPPED_LINE.match(code):
            continue
        found = mutations(code, in_reset_branch and not RESET_BRANCH.search(code))
        if found["control"] or found["datapath"]:
            yield number, code, found


def unit_files(unit):
    """A unit is a folder of rtl/ (all its .v files) or one module (rtl/*/jnd_<unit>.v)."""
    folder = RTL / unit
    if folder.is_dir():
        files = sorted(folder.glob("*.v"))
    else:
        files = sorted(RTL.glob(f"*/jnd_{unit}.v"))
    if not files:
        raise SystemExit(f"error: unit '{unit}' has no RTL files (rtl/{unit}/*.v or rtl/*/jnd_{unit}.v)")
    return files


def read_table():
    if not TABLE.exists():
        raise SystemExit(f"error: {TABLE} is missing")
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        raise SystemExit(f"error: {TABLE} must begin with the header {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"error: {TABLE}:{number}: expected {len(COLUMNS)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def changed_lines(path, revision):
    """Line numbers of path that differ from the committed revision (added or changed)."""
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", revision, "--", str(path)],
                            cwd=REPO, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"error: git diff against {revision} failed: {result.stderr.strip()}")
    numbers = set()
    for line in result.stdout.splitlines():
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk:
            start = int(hunk.group(1))
            count = 1 if hunk.group(2) is None else int(hunk.group(2))
            numbers.update(range(start, start + count))
    return numbers


def command_candidates(args):
    if args.mutation_class not in ("control", "datapath"):
        raise SystemExit("error: class must be control or datapath")
    taken = {(row["file"], row["line"]) for row in read_table()}
    for unit in args.units:
        for path in unit_files(unit):
            relative = path.relative_to(RTL).as_posix()
            allowed = changed_lines(path, args.changed_since) if args.changed_since else None
            for number, _, found in mutable_lines(path):
                if allowed is not None and number not in allowed:
                    continue
                if found[args.mutation_class] and (relative, str(number)) not in taken:
                    print(f"{unit}\t{relative}\t{number}")


def command_add(args):
    rows = read_table()
    used = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    next_id = max(used, default=0) + 1
    added = []
    for line in sys.stdin.read().splitlines():
        if not line.strip():
            continue
        unit, relative, number = line.split("\t")
        source = (RTL / relative).read_text().splitlines()
        code, _ = split_comment(source[int(number) - 1])
        for line_number, _, found in mutable_lines(RTL / relative):
            if line_number == int(number):
                choices = found[args.mutation_class]
                break
        else:
            raise SystemExit(f"error: {relative}:{number} has no {args.mutation_class} mutation")
        chooser = random.Random(f"{args.seed}:{relative}:{number}")
        name, new_code = chooser.choice(choices)
        old_text = code.strip().replace("\t", " ")
        new_text = new_code.strip().replace("\t", " ")
        row = [f"M{next_id:03d}", unit, args.mutation_class, relative, number, old_text, new_text,
               args.test]
        added.append("\t".join(row))
        print(f"M{next_id:03d} {unit} {args.mutation_class} {relative}:{number} {name}: "
              f"{old_text}  ->  {new_text}")
        next_id += 1
    if added:
        with open(TABLE, "a") as table:
            table.write("\n".join(added) + "\n")


def locate_line(lines, index, old):
    """Index of the row's line: its own number, or else the nearest line that
    still reads the same, since edits elsewhere in a file move lines."""
    def reads(number):
        return 0 <= number < len(lines) and split_comment(lines[number])[0].strip() == old
    if reads(index):
        return index
    matches = [number for number in range(len(lines)) if reads(number)]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def read_verdicts():
    """Rows proved equivalent or waived, from verdicts.tsv: id, verdict, reason."""
    verdicts = {}
    if VERDICTS.exists():
        for line in VERDICTS.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or fields[1] not in ("equivalent", "waived"):
                raise SystemExit(f"error: {VERDICTS}: bad line '{line}'")
            verdicts[fields[0]] = (fields[1], fields[2])
    return verdicts


def read_renames():
    """Identifier renames from renames.tsv, old name to the list of new names."""
    renames = {}
    if RENAMES.exists():
        for line in RENAMES.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not all(re.fullmatch(r"\w+", field) for field in fields):
                raise SystemExit(f"error: {RENAMES}: bad line '{line}'")
            renames.setdefault(fields[0], []).append(fields[1])
    return renames


def renamed_texts(row, renames):
    """The row's old and new text under every choice of the renames that apply."""
    variants = [(row["old"], row["new"])]
    for old_name, new_names in renames.items():
        pattern = re.compile(r"\b" + re.escape(old_name) + r"\b")
        grown = []
        for old_text, new_text in variants:
            if not pattern.search(old_text):
                grown.append((old_text, new_text))
                continue
            for new_name in new_names:
                grown.append((pattern.sub(new_name, old_text), pattern.sub(new_name, new_text)))
        variants = grown
    return variants


def squeeze(text):
    return " ".join(text.split())


def find_row(rtl_root, row, renames):
    """Place of the row's line: (path, index, new text), or (None, reason).

    The line is looked for first in the row's own file by its text, nearest to
    its number. A line that a split or a rename moved is looked for in every
    file of the row's folder under the renames of dv/mutants/renames.tsv, with
    runs of blanks ignored, and must then read so on exactly one line.
    """
    path = Path(rtl_root) / row["file"]
    if path.exists():
        index = locate_line(path.read_text().split("\n"), int(row["line"]) - 1, row["old"])
        if index is not None:
            return path, index, row["new"]
    found = []
    for old_text, new_text in renamed_texts(row, renames):
        for candidate in sorted(path.parent.glob("*.v")):
            for index, line in enumerate(candidate.read_text().split("\n")):
                if squeeze(split_comment(line)[0]) == squeeze(old_text):
                    found.append((candidate, index, new_text))
    if len(found) == 1:
        return found[0]
    if not found:
        return None, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"
    places = ", ".join(f"{place.relative_to(rtl_root).as_posix()}:{index + 1}" for place, index, _ in found)
    return None, f"'{row['old']}' reads so on {len(found)} lines ({places})"


def apply_row(rtl_root, row, renames=None):
    """Writes the row's fault into a copy of the RTL; (None, reason) if the line is gone."""
    place = find_row(rtl_root, row, read_renames() if renames is None else renames)
    if place[0] is None:
        return place
    path, index, new_text = place
    lines = path.read_text().split("\n")
    code, comment = split_comment(lines[index])
    indent = code[: len(code) - len(code.lstrip())]
    lines[index] = indent + new_text + (" " + comment if comment else "")
    path.write_text("\n".join(lines))
    return path, index


# Proofs of the rows marked equivalent. Each row has one job in
# dv/mutants/proofs, <id>.sby (SymbiYosys) or <id>.eqy (eqy), and the files
# named <id>.* beside it. The job runs in a folder that also holds a copy of
# rtl/ and the mutated module, renamed to <module>_mutant, in <module>_mutant.v.


def proof_jobs(row_id):
    return [PROOFS / f"{row_id}{suffix}" for suffix in (".sby", ".eqy")
            if (PROOFS / f"{row_id}{suffix}").exists()]


def module_name(text):
    found = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    return found.group(1) if found else None


def prepare_proof(row, folder, fault_row=None):
    """Lays out the proof folder of a row and returns the mutant's module name.

    fault_row, when given, is applied in place of the row itself, which lets a
    job be tried on a fault that a test kills."""
    fault = fault_row or row
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(RTL, folder / "rtl")
    mutated = folder / "mutant_rtl"
    shutil.copytree(RTL, mutated)
    path, where = apply_row(mutated, fault)
    if path is None:
        raise ProofError(where)
    text = path.read_text()
    name = module_name(text)
    if name is None:
        raise ProofError(f"{path.relative_to(mutated).as_posix()} declares no module")
    renamed_text = re.sub(rf"^(\s*module\s+){name}\b", rf"\g<1>{name}_mutant", text, count=1,
                          flags=re.MULTILINE)
    (folder / f"{name}_mutant.v").write_text(renamed_text)
    shutil.rmtree(mutated)
    for path in sorted(PROOFS.glob(f"{row['id']}.*")):
        shutil.copy(path, folder / path.name)
    return name


class ProofError(Exception):
    pass


def descendants(pid):
    """Process ids below pid, found through /proc, since the proof tools start
    their solvers in process groups of their own."""
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def proof_status(job, workdir, returncode):
    """PASS only when the tool says so: sby's status file, or eqy's summary
    and exit code."""
    if job.suffix == ".sby":
        status_file = workdir / "status"
        if not status_file.exists():
            return "ERROR"
        words = status_file.read_text().split()
        status = words[0] if words else "ERROR"
        return status if returncode == 0 or status != "PASS" else "ERROR"
    log = workdir / "logfile.txt"
    text = log.read_text(errors="replace") if log.exists() else ""
    if returncode == 0 and "Successfully proved designs equivalent" in text:
        return "PASS"
    if "Failed to prove equivalence" in text:
        return "FAIL"
    return "ERROR"


def run_proof(row, work, timeout=PROOF_TIMEOUT, fault_row=None):
    """Runs the proof job of a row: (status, job, detail, seconds). Only PASS proves it."""
    jobs = proof_jobs(row["id"])
    if len(jobs) != 1:
        return "ERROR", f"{row['id']}.sby", f"{len(jobs)} jobs named {row['id']}.sby or .eqy", 0.0
    job = jobs[0]
    verdict = read_verdicts().get(row["id"], ("", ""))
    if verdict[0] != "equivalent" or not verdict[1].startswith(job.name):
        return "ERROR", job.name, f"dv/mutants/verdicts.tsv does not mark it equivalent by {job.name}", 0.0
    tool = "sby" if job.suffix == ".sby" else "eqy"
    if shutil.which(tool) is None:
        return "ERROR", job.name, f"{tool} is not installed", 0.0
    folder = work / (row["id"] if fault_row is None else f"{row['id']}_with_{fault_row['id']}")
    try:
        prepare_proof(row, folder, fault_row)
    except ProofError as problem:
        return "ERROR", job.name, str(problem), 0.0
    log_path = folder / "proof.log"
    env = dict(os.environ)
    env.setdefault("TMPDIR", "/tmp")
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen([tool, "-f", "-d", "work", job.name], cwd=folder, stdout=log,
                                   stderr=subprocess.STDOUT, env=env, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            for pid in [process.pid] + descendants(process.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            returncode = process.wait()
            timed_out = True
    seconds = time.monotonic() - start
    if timed_out:
        return "TIMEOUT", job.name, f"limit of {timeout:.0f} s, log {log_path}", seconds
    status = proof_status(job, folder / "work", returncode)
    return status, job.name, "" if status == "PASS" else f"log {log_path}", seconds


def command_prove(args):
    """Runs the proof jobs of the given rows, or of every equivalent row."""
    rows = {row["id"]: row for row in read_table()}
    verdicts = read_verdicts()
    ids = args.ids or [row_id for row_id, (verdict, _) in verdicts.items() if verdict == "equivalent"]
    fault_row = None
    if args.fault:
        if args.fault not in rows:
            raise SystemExit(f"error: {args.fault} is not in the table")
        fault_row = rows[args.fault]
    work = Path(args.build).resolve() / "mutant_proofs"
    work.mkdir(parents=True, exist_ok=True)
    selected = []
    for row_id in ids:
        if row_id not in rows:
            raise SystemExit(f"error: {row_id} is not in the table")
        selected.append(rows[row_id])
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = pool.map(lambda row: (row, run_proof(row, work, args.timeout, fault_row)), selected)
        for row, (status, job, detail, seconds) in results:
            label = row["id"] if fault_row is None else f"{row['id']} with the fault of {fault_row['id']}"
            print(f"{status} {label} proofs/{job} {seconds:.1f}s" + (f" ({detail})" if detail else ""),
                  flush=True)
            if status == "PASS":
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def run_test(command, timeout, rtl_dir, build, log_path):
    env = dict(os.environ)
    for variable in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(variable, None)
    env["RTL_DIR"] = str(rtl_dir)
    env["BUILD"] = str(build)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"# RTL_DIR={rtl_dir}\n# {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=REPO, stdout=log,
                                   stderr=subprocess.STDOUT, env=env, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            status = process.wait()
            timed_out = True
    build_failed = BUILD_FAILED_MARK in Path(log_path).read_text(errors="replace")
    return status, timed_out, build_failed, time.monotonic() - start


def test_command(name):
    result = subprocess.run([sys.executable, str(REPO / "dv" / "run_tests.py"),
                             "--list", str(REPO / "dv" / "tests.list"), "--print-command", name],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    timeout, command = result.stdout.rstrip("\n").split("\t", 1)
    return float(timeout), command


def command_run(args):
    rows = read_table()
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    verdicts = read_verdicts()
    renames = read_renames()
    for row in rows:
        if verdicts.get(row["id"], ("",))[0] == "waived":
            print(f"NOT RUN {row['id']} {row['unit']} {row['class']}: waived, {verdicts[row['id']][1]}")
    waived = [row for row in rows if verdicts.get(row["id"], ("",))[0] == "waived"]
    proved = [row for row in rows if verdicts.get(row["id"], ("",))[0] == "equivalent"]
    rows = [row for row in rows if row["id"] not in verdicts]
    if waived:
        print(f"not run: {len(waived)} waived rows (dv/mutants/verdicts.tsv)")
    if not rows and not proved:
        print(f"error: no mutants in the table for units: {' '.join(args.units) or '(all)'}")
        print("0 passed, 1 failed")
        return 1
    work = Path(args.build).resolve() / "mutants"
    work.mkdir(parents=True, exist_ok=True)

    # Every test must pass on the unchanged RTL before it can kill anything
    tests = {}
    baseline_rtl = work / "baseline" / "rtl"
    shutil.rmtree(baseline_rtl, ignore_errors=True)
    shutil.copytree(RTL, baseline_rtl)
    for name in sorted({row["test"] for row in rows}):
        found = test_command(name)
        if found is None:
            tests[name] = (None, f"test {name} is not in dv/tests.list")
            continue
        timeout, command = found
        log = work / "baseline" / f"{name}.log"
        status, timed_out, _, _ = run_test(command, timeout, baseline_rtl, work / "baseline" / "build",
                                           log)
        if status != 0 or timed_out:
            tests[name] = (None, f"test {name} fails on the unchanged RTL (log {log})")
        else:
            tests[name] = ((timeout, command), "")

    def run_row(row):
        if row in proved:
            place = find_row(RTL, row, renames)
            if place[0] is not None:
                row = dict(row, place=f"{place[0].relative_to(RTL).as_posix()}:{place[1] + 1}")
            status, job, detail, seconds = run_proof(row, work / "proofs")
            return row, "PROVED" if status == "PASS" else f"PROOF_{status}", (job, detail), seconds
        folder = work / row["id"]
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        found, problem = tests[row["test"]]
        if found is None:
            return row, "ERROR", problem, 0.0
        shutil.copytree(RTL, folder / "rtl")
        path, where = apply_row(folder / "rtl", row, renames)
        if path is None:
            return row, "LINE_GONE", where, 0.0
        row = dict(row, place=f"{path.relative_to(folder / 'rtl').as_posix()}:{where + 1}")
        timeout, command = found
        log = folder / "test.log"
        status, timed_out, build_failed, seconds = run_test(command, timeout, folder / "rtl",
                                                            folder / "build", log)
        if build_failed:
            return row, "BUILD_ERROR", f"log {log}", seconds
        if timed_out:
            return row, "TIMEOUT", f"wall-clock limit of {timeout:.0f} s, log {log}", seconds
        if status == 0:
            return row, "SURVIVED", f"log {log}", seconds
        return row, "KILLED", "", seconds

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, verdict, detail, seconds in pool.map(run_row, proved + rows):
            place = row.get("place", f"{row['file']}:{row['line']}")
            if verdict == "PROVED" or verdict.startswith("PROOF_"):
                job, detail = detail
                check = f"proofs/{job}"
            else:
                check = row["test"]
            line = f"{verdict} {row['id']} {row['unit']} {row['class']} {place} {check} {seconds:.1f}s"
            print(line + (f" ({detail})" if detail else ""), flush=True)
            if verdict in ("KILLED", "PROVED"):
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def command_locate(args):
    """Prints where each row of the units applies in rtl/, without changing it."""
    rows = [row for row in read_table() if not args.units or row["unit"] in args.units]
    renames = read_renames()
    failed = 0
    for row in rows:
        place = find_row(RTL, row, renames)
        if place[0] is None:
            failed += 1
            print(f"GONE {row['id']} {row['unit']}: {place[1]}")
        else:
            path, index, new_text = place
            print(f"AT {row['id']} {row['unit']} {path.relative_to(RTL).as_posix()}:{index + 1}: "
                  f"{new_text}")
    print(f"{len(rows) - failed} located, {failed} not")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    locate = commands.add_parser("locate", help="where each row applies in rtl/")
    locate.add_argument("units", nargs="*")
    candidates = commands.add_parser("candidates", help="lines open to a mutation of a class")
    candidates.add_argument("--class", dest="mutation_class", required=True)
    candidates.add_argument("--changed-since", help="only lines added or changed since this git revision")
    candidates.add_argument("units", nargs="+")
    add = commands.add_parser("add", help="append rows for drawn lines read from stdin")
    add.add_argument("--class", dest="mutation_class", required=True)
    add.add_argument("--test", required=True)
    add.add_argument("--seed", required=True)
    prove = commands.add_parser("prove", help="rerun the proof jobs of equivalent rows")
    prove.add_argument("--build", default=os.environ.get("BUILD", "build"))
    prove.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    prove.add_argument("--timeout", type=float, default=PROOF_TIMEOUT,
                       help=f"seconds per job, {PROOF_TIMEOUT:.0f} unless given")
    prove.add_argument("--fault", help="apply this row's fault in place of each job's own, "
                                       "to see the job fail on a fault that a test kills")
    prove.add_argument("ids", nargs="*")
    run = commands.add_parser("run", help="apply and run the rows of some units")
    run.add_argument("--build", default=os.environ.get("BUILD", "build"))
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run.add_argument("units", nargs="*")
    args = parser.parse_args()
    if args.command == "candidates":
        command_candidates(args)
        return 0
    if args.command == "add":
        command_add(args)
        return 0
    if args.command == "locate":
        return command_locate(args)
    if args.command == "prove":
        return command_prove(args)
    return command_run(args)


if __name__ == "__main__":
    sys.exit(main())
