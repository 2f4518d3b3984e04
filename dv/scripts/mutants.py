#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their tests."""
import argparse
import concurrent.futures
import copy
import csv
import os
import queue
import re
import shutil
import subprocess
import signal
import sys
import tempfile
import threading

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE = "dv/mutants/table.tsv"
WAIVERS = "dv/mutants/waivers.txt"
KNOWN_ISSUES = "dv/mutants/known_issues.txt"
EQUIV = "dv/mutants/equiv"
MAX_WAIVERS = 2
LOG_LINES = 20000
LINT = ["slang", "--quiet"]
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "build"]

# Fixed list of operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"&(?!&)", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|enable|count|pointer|full|empty|credit|sequence|tag|timer|"
    r"grant|pending|busy|contained|release)\w*", re.I)


def mutable_lines(path):
    """Lines inside module bodies that hold an operator and no declaration or assertion."""
    lines = []
    in_assertions = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if stripped.startswith("`endif"):
                in_assertions = False
            if in_assertions or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import|function)\b",
                        stripped):
                continue
            # Reset branches are left out: a flipped reset test is caught by any test at all
            if "rst_n" in stripped or "presetn" in stripped:
                continue
            if mutate(stripped) is not None:
                lines.append((number, text.rstrip("\n")))
    return lines


NONBLOCKING = re.compile(r"^(.*?(^|\)|\belse\b|\bbegin\b)\s*[\w\[\]\.:+\-' ]+?)<=")


def mutate(text):
    # The nonblocking assignment itself is no operator: hide it from the patterns
    head, body = "", text
    match = NONBLOCKING.match(text)
    if match:
        head, body = text[:match.end()], text[match.end():]
    for pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            return head + re.sub(pattern, replacement, body, count=1)
    return None


def draw(args):
    units = {}
    with open(args.units) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw and not raw.startswith("#"):
                unit, test, build, *files = raw.split()
                if args.unit and unit != args.unit:
                    continue
                if args.files:
                    files = [path for path in files if path in args.files]
                units[unit] = (test, build, files)
    if args.unit and not units.get(args.unit, (None, None, []))[2]:
        sys.exit(f"no files of unit {args.unit} to draw from")

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    # A drawn line may have moved since its draw: take it where its text now stands
    taken = set()
    for row in rows:
        index = None
        if os.path.exists(row["file"]):
            with open(row["file"]) as handle:
                index = locate(handle.read().split("\n"), row)
        taken.add((row["file"], str(index + 1) if index is not None else row["line"]))

    candidates = {"control": [], "data": []}
    for unit, (test, build, files) in units.items():
        for path in files:
            changed = changed_lines(args.changed_since, path) if args.changed_since else None
            for number, text in mutable_lines(path):
                if (path, str(number)) in taken or (changed is not None and number not in changed):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                candidates[kind].append(f"{unit}\t{path}\t{number}")

    chosen = []
    control = args.count // 2 if args.control is None else args.control
    data = args.count - args.count // 2 if args.data is None else args.data
    for kind, count in (("control", control), ("data", data)):
        if count == 0:
            continue
        # shuf draws the lines, with a fixed random source so that the draw can be repeated
        with tempfile.NamedTemporaryFile("w", delete=False) as listing:
            listing.write("\n".join(candidates[kind]) + "\n")
        seed_file = tempfile.NamedTemporaryFile("wb", delete=False)
        seed_file.write((str(args.seed) * 4096).encode())
        seed_file.close()
        picked = subprocess.run(["shuf", "-n", str(count), "--random-source", seed_file.name,
                                 listing.name], check=True, capture_output=True, text=True).stdout
        os.unlink(listing.name)
        os.unlink(seed_file.name)
        chosen += [(kind, line.split("\t")) for line in picked.splitlines() if line]

    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for kind, (unit, path, number) in chosen:
        with open(path) as handle:
            old = handle.read().splitlines()[int(number) - 1]
        new = mutate(old)
        if new is None or new == old:
            continue
        test, build, _ = units[unit]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                     "line": number, "old": old.strip(), "new": new.strip(), "test": test,
                     "build": build})
        next_id += 1

    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE}")


def changed_lines(revision, path):
    """Numbers of the lines that git diff adds to path since revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], check=True,
                          capture_output=True, text=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def locate(lines, row):
    """Index of the drawn text, the occurrence nearest the recorded line, or None."""
    hits = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None
    return min(hits, key=lambda index: abs(index + 1 - int(row["line"])))


def run_one(row, args):
    cpu = args.cpus.get()
    work = tempfile.mkdtemp(prefix="mutant_")
    try:
        for item in ("rtl", "dv", "Makefile", "tools"):
            source = os.path.join(args.repo, item)
            target = os.path.join(work, item)
            if os.path.isdir(source):
                shutil.copytree(source, target)
            else:
                shutil.copy(source, target)
        # Unmutated sources for an equivalence proof
        shutil.copytree(os.path.join(args.repo, "rtl"), os.path.join(work, "gold", "rtl"))
        path = os.path.join(work, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        index = locate(lines, row)
        if index is None:
            return "GONE", f"{row['file']} no longer holds the drawn text"
        lines[index] = lines[index].replace(row["old"], row["new"])
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        # A mutant that the design's own lint refuses does not build, whatever the simulator makes of it
        module = os.path.splitext(os.path.basename(row["file"]))[0]
        lint = subprocess.run(LINT + ["--top", module, "-f", "rtl/ikr_default.f"], cwd=work,
                              capture_output=True, text=True)
        if lint.returncode != 0:
            first = next((text for text in (lint.stdout + lint.stderr).splitlines()
                          if ": error:" in text), f"exit code {lint.returncode}")
            return "BUILD", f"the mutant does not build, so the row leaves the table: {first}"
        runs = test_runs(row, args)
        if not runs:
            return "ERROR", f"a test of {row['test']} has no run in {args.list} that is not a known issue"
        # The row's runs of one build share a compile in the copy's own cache
        row_args = copy.copy(args)
        if args.cache_option:
            row_args.sim = f"{args.sim} {args.cache_option.replace('{dir}', os.path.join(work, 'cache'))}"
        for test in runs:
            verdict, detail = run_test(row["id"], test, work, row_args, cpu)
            if verdict != "PASSED":
                return verdict, detail
        proof = find_proof(row, args)
        if proof:
            # The proof reads gold/rtl and the mutated rtl of this copy
            name = os.path.basename(proof)
            if proof.endswith(".sby"):
                # A miter proof names its files relative to itself, so it runs from the copy
                shutil.copy(proof, work)
                command = ["sby", "-f", "-d", "sby", name]
            else:
                command = ["eqy", "-f", "-d", "eqy", proof]
            check = subprocess.Popen(command, cwd=work,
                                     stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                     start_new_session=True)
            try:
                check.wait(timeout=args.proof_timeout)
            except subprocess.TimeoutExpired:
                os.killpg(check.pid, signal.SIGKILL)
                check.wait()
                return "SURVIVED", f"{EQUIV}/{name} did not finish in {args.proof_timeout} s"
            if check.returncode == 0:
                return "EQUIVALENT", f"proved by {EQUIV}/{name}"
            return "SURVIVED", f"{EQUIV}/{name} failed, rc {check.returncode}"
        if row["id"] in args.waivers:
            return "WAIVED", args.waivers[row["id"]]
        if row["id"] in args.known_issues:
            return "KNOWN", args.known_issues[row["id"]]
        return "SURVIVED", f"{row['file']}:{index + 1} {row['new']}"
    finally:
        shutil.rmtree(work, ignore_errors=True)
        args.cpus.put(cpu)


def test_runs(row, args):
    """The listed runs of the row's tests in their order, those of the row's own build first.

    Known issues are left out, because their failure says nothing of the mutant. The runs of
    the other builds come last, because each other build costs its own compile of the mutant,
    which a kill in the row's own build saves. The proofs' checkers are left out for the same
    reason.
    """
    listed = run_tests.parse_list(args.list)
    runs = []
    for name in row["test"].split(","):
        found = [dict(test, checkers=False) for test in listed
                 if test["name"] == name and not test["known"]]
        if not found:
            return []
        runs += found
    return sorted(runs, key=lambda test: test["build"] != row["build"])


# A simulator error, a fatal stop or a unit testbench's failed check ends the run at once
SIMULATOR_ERROR = re.compile(r"^(ERROR|FATAL):")
TESTBENCH_FAILURE = re.compile(r"^(FAIL\b|ERROR at cycle|TEST \S+ FAILED)")
STARTED = re.compile(r"^(TEST \S+ (PASSED|FAILED)|\d+ passed, \d+ failed|FAIL\b|ERROR at cycle)|Time: \d+",
                     re.M)


def run_test(row_id, test, work, args, cpu=None):
    """Run one listed test in the mutant's copy, stopping at its first failure."""
    label = f"{test['name']}[{test['build']},{test['seed']}]"
    command = run_tests.on_cpu(cpu, run_tests.command_for(test, args))
    output = []
    stopped = None
    expired = threading.Event()
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True)

    def expire():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(args.timeout, expire)
    timer.start()
    try:
        reported = None
        for line in process.stdout:
            if len(output) < LOG_LINES:
                output.append(line)
            # A simulator error counts once the next line gives its simulation time
            if reported and line.lstrip().startswith("Time:"):
                stopped = reported
            elif TESTBENCH_FAILURE.match(line):
                stopped = line.strip()
            reported = line.strip() if SIMULATOR_ERROR.match(line) else None
            if stopped:
                os.killpg(process.pid, signal.SIGKILL)
                break
        process.stdout.close()
        code = process.wait()
    finally:
        timer.cancel()
    timed_out = expired.is_set() and stopped is None
    text = "".join(output)
    if args.logs:
        with open(os.path.join(args.logs, f"{row_id}_{test['name']}_{test['build']}_{test['seed']}.log"), "w") as log:
            log.write(text)
    if stopped:
        return "KILLED", f"by {label}: {stopped}"
    if timed_out:
        return "TIMEOUT", f"{label} reached the wall-clock limit of {args.timeout} s, which is no kill"
    if not STARTED.search(text):
        return "BUILD", "the mutant does not build, so the row leaves the table"
    if test["build"] in run_tests.UNIT_BUILDS:
        summary = re.findall(r"^(\d+) passed, (\d+) failed", text, re.M)
        passed = code == 0 and bool(summary) and summary[-1][1] == "0" and summary[-1][0] != "0"
    else:
        passed = code == 0 and re.search(rf"^TEST {re.escape(test['name'])} PASSED$", text, re.M) \
            is not None
    if not passed:
        return "KILLED", f"by {label}, exit code {code}"
    return "PASSED", label


def find_proof(row, args):
    for suffix in (".eqy", ".sby"):
        proof = os.path.abspath(os.path.join(args.repo, EQUIV, row["id"] + suffix))
        if os.path.exists(proof):
            return proof
    return None


def has_proof(row, args):
    return find_proof(row, args) is not None


def read_waivers(path):
    waivers = {}
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                fields = raw.strip().split(None, 1)
                if fields and not fields[0].startswith("#"):
                    waivers[fields[0]] = fields[1] if len(fields) > 1 else ""
    return waivers


def run(args):
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    args.waivers = read_waivers(os.path.join(args.repo, WAIVERS))
    args.known_issues = read_waivers(os.path.join(args.repo, KNOWN_ISSUES))
    args.list = os.path.abspath(args.list)
    if args.logs:
        os.makedirs(args.logs, exist_ok=True)
    if len(args.waivers) > MAX_WAIVERS or not all(args.waivers.values()):
        print(f"{WAIVERS}: at most {MAX_WAIVERS} waivers, each with a reason")
        return 1
    if not all(args.known_issues.values()) or set(args.known_issues) & set(args.waivers):
        print(f"{KNOWN_ISSUES}: each row with a reason, and none of them waived")
        return 1
    args.cpus = queue.Queue()
    for cpu in run_tests.job_cpus(args.jobs):
        args.cpus.put(cpu)
    enabled = set(args.units_enabled.split(",")) if args.units_enabled else None
    selected = [row for row in rows if (enabled is None or row["unit"] in enabled)
                and re.search(args.ids, row["id"])]
    counts = {}
    # Rows with a proof start first, because the proof is the longest step of a run
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        proofs = [row for row in selected if has_proof(row, args)]
        futures = {row["id"]: pool.submit(run_one, row, args)
                   for row in proofs + [row for row in selected if row not in proofs]}
        for row in selected:
            verdict, detail = futures[row["id"]].result()
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{verdict} {row['id']} {row['unit']}: {detail}", flush=True)
    # A waived survivor counts neither as a kill nor as a failure. A listed known issue is a
    # survivor that is neither killed, proved nor waived, reported as such without failing.
    killed = counts.get("KILLED", 0) + counts.get("EQUIVALENT", 0)
    others = len(selected) - killed - counts.get("WAIVED", 0) - counts.get("KNOWN", 0)
    print("mutants: " + ", ".join(f"{verdict.lower()} {count}" for verdict, count in sorted(counts.items())))
    print(f"{killed} passed, {others} failed")
    return 1 if others else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", default="dv/mutants/units.txt")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--unit", default="", help="draw from this unit only")
    draw_parser.add_argument("--files", nargs="*", default=[],
                             help="draw from these of the unit's files only")
    draw_parser.add_argument("--changed-since", default="",
                             help="draw only from lines that git diff adds since this revision")
    draw_parser.add_argument("--control", type=int, help="control lines to draw, else half of count")
    draw_parser.add_argument("--data", type=int, help="other lines to draw, else the rest of count")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--sim", required=True)
    run_parser.add_argument("--cache-option", default="",
                            help="simulator options that keep the compiled design, {dir} is replaced")
    run_parser.add_argument("--list", default="dv/tests/list.txt")
    run_parser.add_argument("--repo", default=".")
    run_parser.add_argument("--units-enabled", default="")
    run_parser.add_argument("--ids", default="", help="regular expression on row ids")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=600)
    # M115's proof took up to nine minutes at a load of 30, so a proof gets twice a test run's limit
    run_parser.add_argument("--proof-timeout", type=int, default=1200)
    run_parser.add_argument("--random-start", default="",
                            help="simulator options for a random start state, {seed} is replaced")
    run_parser.add_argument("--logs", default="", help="folder for each run's log")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
