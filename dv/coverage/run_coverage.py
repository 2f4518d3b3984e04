#!/usr/bin/env python3
"""Line, branch and covergroup coverage of the listed tests, built and run under Verilator."""
import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import run_tests  # noqa: E402

TARGET_PERCENT = 90.0
TOP_BUILDS = {"default": [], "lite": ["-DIKR_LITE"]}

# The testbench carries width and side-effect warnings that the simulator accepts, so -Wno-fatal
# keeps them from stopping the build. They stay in each build log with their count, and the RTL
# itself is held to -Wall by the lint target. The generated files are compiled in 24 groups, about
# 1.6 MB each on the default top level. Compiled one by one, every file reads the whole precompiled
# header again, which cost a third more processor time, and a few much larger groups once took most
# of an hour each on one core.
VERILATOR_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                     "--timescale", "1ns/1ps", "--output-groups", "24", "-Wno-fatal"]

# Verilator's runtime sources compile alike in every build, so the builds share their objects
OBJCACHE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "objcache.sh")

# The model's code is compiled with -O1, not Verilator's -Os. On the default top level it compiled
# in about 15% less processor time and ran 10 to 15% faster, with the same coverage data.
MAKE_OPTIONS = ["--MAKEFLAGS", f"OBJCACHE={OBJCACHE}", "--MAKEFLAGS", "OPT_FAST=-O1"]

# A unit testbench runs for seconds, so its model is compiled without optimization
UNIT_MAKE_OPTIONS = ["--MAKEFLAGS", f"OBJCACHE={OBJCACHE}", "--MAKEFLAGS", "OPT_FAST=-O0"]


class ReportError(Exception):
    pass


def label_of(test):
    return f"{test['name']}[{test['build']},{test['seed']}]"


def build_key(test):
    # Runs from a random start state use the default build
    if test["build"] in run_tests.UNIT_BUILDS:
        return f"{test['name']}_{test['build']}"
    return "default" if test["build"] == "random" else test["build"]


def build(key, test, args, jobs):
    obj_dir = os.path.join(args.build, "obj", key)
    log_path = os.path.join(args.build, "logs", f"build_{key}.log")
    make_options = MAKE_OPTIONS
    if test["build"] in run_tests.UNIT_BUILDS:
        unit = test["name"]
        sources = run_tests.UNIT_BUILDS[test["build"]] + [
            "--top-module", f"ikr_{unit}_tb", "-f", f"dv/unit/{unit}/files.f"]
        make_options = UNIT_MAKE_OPTIONS
    else:
        sources = TOP_BUILDS[key] + ["--top-module", "ikr_tb", "-f", f"rtl/ikr_{key}.f",
                                     "-f", "dv/tb/files.f"]
    start = time.time()
    command = ["verilator"] + VERILATOR_OPTIONS + make_options + ["-j", str(jobs), "--Mdir", obj_dir,
                                                                  "-o", "Vtb"] + sources
    objects = os.path.abspath(os.path.join(args.build, "objcache"))
    code, text, cpu_seconds = run_tests.run_measured(command, log_path, None,
                                                     env=dict(os.environ, IKR_OBJCACHE=objects))
    times = f"{time.time() - start:.0f} s, {cpu_seconds:.0f} CPU s"
    if code == 0 and os.path.exists(os.path.join(obj_dir, "Vtb")):
        warnings = len(re.findall(r"^%Warning-", text, re.M))
        return True, [f"BUILT {key} {times}, {warnings} warnings ({log_path})"]
    return False, [f"BUILD FAILED {key} {times} ({log_path})"] + \
        [f"  {error}" for error in re.findall(r"^%Error[^\n]*", text, re.M)[:5]]


def run(test, args):
    stem = f"{test['name']}_{test['build']}_{test['seed']}"
    log_path = os.path.join(args.build, "logs", stem + ".log")
    data_path = os.path.join(args.build, "data", stem + ".dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    command = ["stdbuf", "-oL", os.path.join(args.build, "obj", build_key(test), "Vtb"),
               f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data_path}"]
    if test["build"] == "random":
        # Every variable the testbench leaves without a value starts random, the design's too
        command.append("+verilator+rand+reset+2")
    if test["build"] not in run_tests.UNIT_BUILDS:
        command.append(f"+test={test['name']}")
    command += getattr(args, "plusargs", [])
    # The log is written as the run goes, so that a run cut at the limit shows how far it got
    start = time.time()
    code, _, cpu_seconds = run_tests.run_measured(command, log_path, args.timeout)
    seconds = time.time() - start
    with open(log_path, "a") as log:
        log.write(f"\nexit code {code} after {seconds:.0f} s, {cpu_seconds:.0f} CPU s\n")
    with open(log_path, errors="replace") as log:
        passed = run_tests.passed(test, code, log.read()) and os.path.exists(data_path)
    times = f"{seconds:.0f} s, {cpu_seconds:.0f} CPU s"
    if passed:
        return test, True, data_path, f"PASS {label_of(test)} {times}"
    note = "" if os.path.exists(data_path) else ", no coverage data"
    return test, False, data_path, f"FAIL {label_of(test)} {times}{note} ({log_path})"


def build_and_run(key, tests, args):
    ok, lines = build(key, tests[0], args, 1)
    return ok, lines, [run(test, args) for test in tests] if ok else []


def run_all(tests, args, out):
    """Each build once, then its runs; returns the runs, the RTL files built and the failures."""
    builds = collections.OrderedDict()
    for test in tests:
        builds.setdefault(build_key(test), []).append(test)
    runs, compiled, failures = [], set(), 0

    def built(ok, lines, key):
        nonlocal failures
        for line in lines:
            out(line)
        if not ok:
            failures += 1
            for test in builds[key]:
                out(f"NOT RUN {label_of(test)}: its build failed")
            return False
        # Verilator lists the files it read
        for path in glob.glob(os.path.join(args.build, "obj", key, "*__verFiles.dat")):
            with open(path) as handle:
                compiled.update(re.findall(r'^S .* "(rtl/[^"]+)"$', handle.read(), re.M))
        return True

    def finished(result):
        nonlocal failures
        runs.append(result)
        failures += not result[1]
        out(result[3])

    # The top levels one after the other on every core, since most runs wait for them. Then one
    # task per core: each unit build with its runs first, because they take longest.
    ready = [test for key in builds if key in TOP_BUILDS
             and built(*build(key, builds[key][0], args, args.jobs), key) for test in builds[key]]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        units = {pool.submit(build_and_run, key, builds[key], args): key
                 for key in builds if key not in TOP_BUILDS}
        tops = [pool.submit(run, test, args) for test in ready]
        for future in concurrent.futures.as_completed(list(units) + tops):
            if future not in units:
                finished(future.result())
                continue
            ok, lines, results = future.result()
            if built(ok, lines, units[future]):
                for result in results:
                    finished(result)
    return runs, compiled, failures


def read_exclusions(path):
    """Excluded RTL line ranges and waived covergroup bins, each with its reason."""
    exclusions, waivers = [], {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            waiver = re.fullmatch(r"bin\s+(\w+\.\w+\.\w+)\s+(\S.*)", line)
            lines = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)", line)
            if waiver:
                waivers[waiver.group(1)] = waiver.group(2)
            elif lines and os.path.exists(lines.group(1)):
                file_name, first, last, reason = lines.groups()
                first, last = int(first), int(last or first)
                with open(file_name) as source:
                    if not 0 < first <= last <= sum(1 for _ in source):
                        raise ReportError(f"{path}:{number}: lines {first}-{last} outside {file_name}")
                exclusions.append({"file": file_name, "first": first, "last": last,
                                   "reason": reason, "points": 0})
            elif line and not line.startswith("#"):
                raise ReportError(f"{path}:{number}: expected 'rtl/FILE:FIRST[-LAST] reason' "
                                  "with an existing file, or 'bin GROUP.POINT.BIN reason'")
    return exclusions, waivers


def read_info(path, lines, branches):
    """Adds the line and branch records of an lcov file to the two counts."""
    current = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            fields = line.split(":", 1)[-1].split(",")
            if line.startswith("SF:"):
                current = os.path.normpath(line[3:])
            elif line == "end_of_record":
                current = None
            elif line.startswith("DA:") and current and len(fields) >= 2:
                lines[(current, int(fields[0]))] += int(fields[1])
            elif line.startswith("BRDA:") and current and len(fields) == 4:
                count = 0 if fields[3] == "-" else int(fields[3])
                branches[(current, int(fields[0]), fields[1], fields[2])] += count
            elif line and not re.fullmatch(r"(TN|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):.*", line):
                raise ReportError(f"{path}:{number}: cannot parse {line!r}")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def rtl_report(args, compiled, exclusions, out):
    # Branches from the branch file only
    lines, branches = collections.defaultdict(int), collections.defaultdict(int)
    read_info(os.path.join(args.build, "line.info"), lines, collections.defaultdict(int))
    read_info(os.path.join(args.build, "branch.info"), lines, branches)

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for column, points in ((0, lines), (2, branches)):
        for key, count in points.items():
            file_name, line = key[0], key[1]
            excluded = [e for e in exclusions if e["file"] == file_name and e["first"] <= line <= e["last"]]
            for exclusion in excluded[:1]:
                exclusion["points"] += 1
            if file_name.startswith("rtl/") and not excluded:
                per_file[file_name][column] += count > 0
                per_file[file_name][column + 1] += 1
    if not per_file:
        raise ReportError("no RTL coverage points in the merged data")

    def row(name, numbers):
        out(f"{name:44} {numbers[0]:5}/{numbers[1]:<5} {percent(numbers[0], numbers[1]):5.1f}%"
            f" {numbers[2]:6}/{numbers[3]:<6} {percent(numbers[2], numbers[3]):5.1f}%")

    out(f"{'RTL file':44} {'lines':>15} {'branches':>17}")
    for file_name in sorted(per_file):
        row(file_name, per_file[file_name])
    totals = [sum(numbers[column] for numbers in per_file.values()) for column in range(4)]
    row("total", totals)

    # Files without points hold only packages, instances and continuous assignments, or are in
    # no build at all
    for root, _, files in os.walk("rtl"):
        for name in sorted(files):
            path = os.path.join(root, name)
            if name.endswith(".sv") and not name.endswith("_pkg.sv") and path not in per_file:
                out(f"{path:44} {'no line or branch points' if path in compiled else 'in no build'}")
    for exclusion in exclusions:
        out(f"excluded {exclusion['file']}:{exclusion['first']}-{exclusion['last']} "
            f"({exclusion['points']} points): {exclusion['reason']}")
    return percent(totals[0], totals[1]), percent(totals[2], totals[3])


def bin_report(merged, waivers, out):
    """Merged count of every covergroup bin, named group.point.bin, read from the data file."""
    bins = collections.OrderedDict()
    with open(merged, encoding="utf-8", errors="replace") as handle:
        if not handle.readline().startswith("# SystemC::Coverage"):
            raise ReportError(f"{merged}: not a coverage data file")
        for number, raw in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", raw)
            pairs = [pair.split("\x02", 1) for pair in match.group(1).split("\x01") if pair] \
                if match else [[]]
            if any(len(pair) != 2 for pair in pairs):
                raise ReportError(f"{merged}:{number}: cannot parse point")
            fields = dict(pairs)
            if "bin" not in fields or fields.get("bin_type") in ("ignore", "illegal"):
                continue
            parts = fields.get("h", "").split(".")
            if len(parts) < 3:
                raise ReportError(f"{merged}:{number}: cannot parse covergroup bin {fields.get('h')!r}")
            name = ".".join([re.sub(r"^__vlAnonCG_", "", parts[-3])] + parts[-2:])
            bins[name] = bins.get(name, 0) + int(match.group(2))
    if not bins:
        raise ReportError("no covergroup bins in the merged data")

    out(f"covergroup bins: {sum(1 for count in bins.values() if count)} hit, "
        f"{sum(1 for count in bins.values() if not count)} missed")
    points = collections.OrderedDict()
    for name, count in bins.items():
        points.setdefault(name.rsplit(".", 1)[0], []).append((name.rsplit(".", 1)[1], count))
    for point, entries in points.items():
        out(f"  {point:50} {sum(1 for _, count in entries if count):4}/{len(entries):<4}")
        for bin_name, count in entries:
            if not count:
                out(f"    missed {bin_name}")
    for name, reason in waivers.items():
        if name not in bins:
            raise ReportError(f"waived bin {name} is no covergroup bin")
        out(f"waived {name} ({'hit' if bins[name] else 'missed'}): {reason}")
    return bins


def plan_rows(args):
    """Rows of the test plan's cover point table: point, description, tests, covergroup bins."""
    if not os.path.exists(args.plan):
        raise ReportError(f"no test plan {args.plan}, so its cover points cannot be reported")
    with open(args.plan) as handle:
        section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~^]{3,}\n|\Z)", handle.read(),
                            re.M | re.S)
    if not section:
        raise ReportError(f"{args.plan}: no section 'Cover points'")
    rows = re.findall(r"^   \* - (.*?)\n     - (.*?)\n     - (.*?)\n     - (.*?)\n(?=   \* - |\s*$)",
                      section.group(1) + "\n", re.M | re.S)
    rows = [[" ".join(cell.split()) for cell in row] for row in rows]
    if len(rows) < 2 or rows[0][3] != "Covergroup bin":
        raise ReportError(f"{args.plan}: cannot parse the cover point table")
    return rows[1:]


def plan_report(args, bins, waivers, passed_names, listed, out):
    """Each cover point of the test plan by its bins, or by its tests where it has none.

    A reference names a bin (group.point.bin) or a whole coverpoint or cross (group.point), which
    counts as hit when every bin of it was hit."""
    counts = {"hit": 0, "missed": 0, "waived": 0, "by test": 0}
    lines = []
    for point, _, tests, references in plan_rows(args):
        if references == "none":
            names = re.findall(r"``(\w+)``", tests)
            missing = [name for name in names if name not in passed_names]
            if names and not missing:
                counts["by test"] += 1
                lines.append(f"  by test  {point} (no bin, {', '.join(names)} passed)")
            else:
                counts["missed"] += 1
                why = ", ".join(f"{name} {'did not pass here' if name in listed else 'is not listed'}"
                                for name in missing) or "names no test"
                lines.append(f"  MISSED   {point} (no bin, {why})")
            continue
        wanted = []
        for reference in re.findall(r"``([\w.]+)``", references):
            found = [name for name in bins if reference in (name, name.rsplit(".", 1)[0])]
            if not found:
                kind = "covergroup bin" if reference.count(".") == 2 else "coverpoint or cross"
                raise ReportError(f"{args.plan}: cover point '{point}' names {reference}, "
                                  f"which is no {kind}")
            wanted += found
        if not wanted:
            raise ReportError(f"{args.plan}: cannot parse the bins of cover point '{point}'")
        missed = [name for name in wanted if not bins[name]]
        unwaived = [name for name in missed if name not in waivers]
        if not missed:
            counts["hit"] += 1
            lines.append(f"  hit      {point}")
        elif not unwaived:
            counts["waived"] += 1
            lines.append(f"  waived   {point}: {', '.join(missed)} missed, each waived")
        else:
            counts["missed"] += 1
            lines.append(f"  MISSED   {point}: {', '.join(unwaived)}")
    out(f"test plan cover points: {counts['hit']} hit, {counts['missed']} missed, "
        f"{counts['waived']} missed with a waiver, {counts['by test']} without a bin whose test "
        "passed")
    for line in lines:
        out(line)
    return counts["missed"]


def report(args, out):
    listed = run_tests.parse_list(args.list)
    tests = [test for test in listed if re.search(args.only, test["name"])]
    try:
        read_exclusions(args.exclusions)
    except (ReportError, OSError) as error:
        out(f"exclusions: {error}")
        return 1
    unknown = [test for test in tests if test["build"] not in
               list(TOP_BUILDS) + list(run_tests.UNIT_BUILDS) + ["random"]]
    if not tests or unknown:
        out(f"unknown build {unknown[0]['build']} for {unknown[0]['name']}" if unknown
            else "no tests selected")
        return 1
    for test in tests:
        if test["known"]:
            out(f"SKIP {label_of(test)}: known issue: {test['known']}")
    chosen = [test for test in tests if not test["known"] and (test["coverage"] or args.all_runs)]
    left_out = sum(1 for test in tests if not test["known"] and test not in chosen)
    if left_out:
        out(f"{left_out} runs marked no-coverage in {args.list} left out (make test runs them)")

    runs, compiled, failures = run_all(chosen, args, out)
    data_files = sorted(data for _, passed, data, _ in runs if passed)
    if not data_files:
        out("no coverage data to report")
        return 1

    # Merge the passing runs and report
    merged = os.path.join(args.build, "merged.dat")
    try:
        subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True,
                       stdout=subprocess.DEVNULL)
        for kind in ("line", "branch"):
            subprocess.run(["verilator_coverage", "--filter-type", kind, "--write-info",
                            os.path.join(args.build, f"{kind}.info"), merged], check=True,
                           stdout=subprocess.DEVNULL)
        exclusions, waivers = read_exclusions(args.exclusions)
        out("")
        out(f"coverage of {len(data_files)} passing runs, {left_out} runs marked no-coverage left out")
        line_percent, branch_percent = rtl_report(args, compiled, exclusions, out)
        out("")
        bins = bin_report(merged, waivers, out)
        out("")
        passed_names = {test["name"] for test, passed, _, _ in runs if passed}
        plan_missed = plan_report(args, bins, waivers, passed_names,
                                  {test["name"] for test in listed}, out)
    except (ReportError, subprocess.CalledProcessError, OSError, ValueError) as error:
        out(f"report failed: {error}")
        return 1

    out("")
    if min(line_percent, branch_percent) < TARGET_PERCENT:
        out(f"coverage below target: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
            f"target {TARGET_PERCENT:.0f}% of each")
        failures += 1
    if plan_missed:
        out(f"{plan_missed} test plan cover points missed without a waiver")
        failures += 1
    out(f"{failures} failures" if failures else
        f"every build and run passed, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
        "every test plan cover point hit or waived")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--all-runs", action="store_true", help="also the runs marked no-coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    started = time.time()
    shutil.rmtree(os.path.join(args.build, "objcache"), ignore_errors=True)
    for folder in ("obj", "logs", "data"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    with open(os.path.join(args.build, "summary.txt"), "w") as summary:
        def out(text):
            print(text, flush=True)
            summary.write(text + "\n")
            summary.flush()
        status = report(args, out)
        out(f"wall time {time.time() - started:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
