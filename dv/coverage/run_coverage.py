#!/usr/bin/env python3
"""Line, branch and covergroup coverage of the listed tests, built and run under Verilator."""
import argparse
import collections
import concurrent.futures
import importlib.util
import json
import os
import re
import shutil
import subprocess
import sys
import time

TARGET_PERCENT = 90.0
TOP_BUILDS = {"default": [], "lite": ["-DIKR_LITE"]}
UNIT_BUILDS = {"unit": [], "unit_lite": ["-GLite=1"]}

# Runs from a random start state use the default build's executable
RUN_BUILD = {"random": "default"}

# Verilator options for every build. The testbench carries width and side-effect warnings that
# the simulator accepts, so -Wno-fatal keeps them from stopping the build. They stay in each
# build log and their count is printed, and the RTL itself is held to -Wall by the lint target.
# Every generated file is compiled on its own, because a few concatenated files took most of
# an hour to compile on one core each.
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps",
    "--output-groups", "0",
    "-Wno-fatal",
]

# Runs known to take long are started first, so they do not finish last. Each run writes its
# times to the build folder, and a clean clone takes the committed copy of an earlier run's times.
TIMES_FILE = "run_times.txt"
COMMITTED_TIMES = os.path.join("dv", "coverage", TIMES_FILE)
TIMES_HEADER = ("# Seconds of each coverage run, written by dv/coverage/run_coverage.py "
                "to order the runs\n")


class ReportError(Exception):
    pass


def load_list_parser():
    path = os.path.join("dv", "scripts", "run_tests.py")
    spec = importlib.util.spec_from_file_location("ikr_run_tests", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.parse_list


def label_of(test):
    return f"{test['name']}[{test['build']},{test['seed']}]"


def build_key(test):
    if test["build"] in UNIT_BUILDS:
        return f"{test['name']}_{test['build']}"
    return RUN_BUILD.get(test["build"], test["build"])


def build_command(key, test, obj_dir, jobs):
    command = ["verilator"] + VERILATOR_OPTIONS + ["-j", str(jobs), "--Mdir", obj_dir, "-o", "Vtb"]
    if test["build"] in UNIT_BUILDS:
        unit = test["name"]
        return command + UNIT_BUILDS[test["build"]] + [
            "--top-module", f"ikr_{unit}_tb", "-f", f"dv/unit/{unit}/files.f"]
    return command + TOP_BUILDS[key] + [
        "--top-module", "ikr_tb", "-f", f"rtl/ikr_{key}.f", "-f", "dv/tb/files.f"]


def source_files(command):
    """Source files named by the -f lists of a build command."""
    files = set()
    lists = [command[i + 1] for i, word in enumerate(command) if word == "-f"]
    while lists:
        with open(lists.pop()) as handle:
            for raw in handle:
                words = raw.split("//")[0].split()
                if len(words) == 2 and words[0] == "-f":
                    lists.append(words[1])
                elif len(words) == 1 and not words[0].startswith(("+", "-")):
                    files.add(os.path.normpath(words[0]))
    return files


def build(key, test, args):
    obj_dir = os.path.join(args.build, "obj", key)
    log_path = os.path.join(args.build, "logs", f"build_{key}.log")
    jobs = args.jobs if key in TOP_BUILDS else 1
    start = time.time()
    with open(log_path, "w") as log:
        code = subprocess.run(build_command(key, test, obj_dir, jobs), stdout=log,
                              stderr=subprocess.STDOUT).returncode
    with open(log_path) as log:
        text = log.read()
    warnings = len(re.findall(r"^%Warning-", text, re.M))
    errors = re.findall(r"^%Error[^\n]*", text, re.M)
    executable = os.path.join(obj_dir, "Vtb")
    ok = code == 0 and os.path.exists(executable)
    return key, ok, warnings, errors[:5], time.time() - start, log_path


def run(test, args):
    key = build_key(test)
    label = label_of(test)
    stem = f"{test['name']}_{test['build']}_{test['seed']}"
    log_path = os.path.join(args.build, "logs", stem + ".log")
    data_path = os.path.join(args.build, "data", stem + ".dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    # Line-buffered output where stdbuf is at hand, so that the log follows the run
    command = ["stdbuf", "-oL"] if shutil.which("stdbuf") else []
    command += [os.path.join(args.build, "obj", key, "Vtb"), f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data_path}"]
    if test["build"] == "random":
        # Every variable the testbench leaves without a value starts random, the design's too
        command.append("+verilator+rand+reset+2")
    if test["build"] not in UNIT_BUILDS:
        command.append(f"+test={test['name']}")
    command += getattr(args, "plusargs", [])
    # The log is written as the run goes, so that a run cut at the limit shows how far it got
    start = time.time()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            code = -1
    seconds = time.time() - start
    with open(log_path, "a") as log:
        if code == -1:
            log.write(f"\nwall-clock limit of {args.timeout} s reached\n")
        log.write(f"\nexit code {code} after {seconds:.0f} s\n")
    with open(log_path, errors="replace") as log:
        output = log.read()

    # Same pass rule as the test runner
    if test["build"] in UNIT_BUILDS:
        summary = re.findall(r"^(\d+) passed, (\d+) failed", output, re.M)
        passed = code == 0 and bool(summary) and summary[-1][1] == "0" and summary[-1][0] != "0"
    else:
        passed = code == 0 and re.search(rf"^TEST {re.escape(test['name'])} PASSED$", output,
                                         re.M) is not None and "FAILED" not in output
    has_data = os.path.exists(data_path)
    return test, label, passed and has_data, has_data, seconds, log_path, data_path


def read_exclusions(path):
    """Excluded RTL line ranges and waived cover points, each with its reason."""
    exclusions = []
    waivers = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"bin\s+(\w+\.\w+\.\w+)\s+(\S.*)", line)
            if match:
                waivers[match.group(1)] = match.group(2)
                continue
            match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)", line)
            if not match:
                raise ReportError(f"{path}:{number}: expected 'rtl/FILE:FIRST[-LAST] reason' "
                                  "or 'bin GROUP.POINT.BIN reason'")
            file_name, first, last, reason = match.groups()
            first = int(first)
            last = int(last) if last else first
            if not os.path.exists(file_name):
                raise ReportError(f"{path}:{number}: no file {file_name}")
            with open(file_name) as source:
                length = sum(1 for _ in source)
            if first > last or last > length:
                raise ReportError(f"{path}:{number}: lines {first}-{last} outside {file_name}")
            exclusions.append({"file": file_name, "first": first, "last": last,
                               "reason": reason, "points": 0})
    return exclusions, waivers


def excluded(exclusions, file_name, line):
    for exclusion in exclusions:
        if exclusion["file"] == file_name and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["points"] += 1
            return True
    return False


def read_info(path):
    """Line and branch records of an lcov file, summed over duplicate records."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    current = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            where = f"{path}:{number}"
            if line.startswith("SF:"):
                current = os.path.normpath(line[3:])
            elif line == "end_of_record":
                current = None
            elif line.startswith("DA:"):
                fields = line[3:].split(",")
                if current is None or len(fields) < 2:
                    raise ReportError(f"{where}: cannot parse {line!r}")
                lines[(current, int(fields[0]))] += int(fields[1])
            elif line.startswith("BRDA:"):
                fields = line[5:].split(",")
                if current is None or len(fields) != 4:
                    raise ReportError(f"{where}: cannot parse {line!r}")
                count = 0 if fields[3] == "-" else int(fields[3])
                branches[(current, int(fields[0]), fields[1], fields[2])] += count
            elif re.fullmatch(r"(TN|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):.*", line) or not line:
                continue
            else:
                raise ReportError(f"{where}: cannot parse {line!r}")
    return lines, branches


def read_points(path):
    """Every point of a merged coverage data file as a field dictionary with its count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path}: not a coverage data file")
        for number, raw in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", raw)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse point")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if not pair:
                    continue
                if "\x02" not in pair:
                    raise ReportError(f"{path}:{number}: cannot parse field {pair!r}")
                name, value = pair.split("\x02", 1)
                fields[name] = value
            points.append((fields, int(match.group(2))))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def rtl_report(line_info, branch_info, exclusions, compiled_files, out):
    lines, _ = read_info(line_info)
    branch_lines, branches = read_info(branch_info)
    for key, count in branch_lines.items():
        lines[key] += count

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, line), count in lines.items():
        if not file_name.startswith("rtl/") or excluded(exclusions, file_name, line):
            continue
        per_file[file_name][0] += count > 0
        per_file[file_name][1] += 1
    for (file_name, line, _, _), count in branches.items():
        if not file_name.startswith("rtl/") or excluded(exclusions, file_name, line):
            continue
        per_file[file_name][2] += count > 0
        per_file[file_name][3] += 1
    if not per_file:
        raise ReportError("no RTL coverage points in the merged data")

    out(f"{'RTL file':44} {'lines':>15} {'branches':>17}")
    totals = [0, 0, 0, 0]
    for file_name in sorted(per_file):
        numbers = per_file[file_name]
        totals = [a + b for a, b in zip(totals, numbers)]
        out(f"{file_name:44} {numbers[0]:5}/{numbers[1]:<5} {percent(numbers[0], numbers[1]):5.1f}%"
            f" {numbers[2]:6}/{numbers[3]:<6} {percent(numbers[2], numbers[3]):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    out(f"{'total':44} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}%"
        f" {totals[2]:6}/{totals[3]:<6} {branch_percent:5.1f}%")

    # Files without points hold only packages, instances and continuous assignments, or are in
    # no build at all
    for root, _, files in os.walk("rtl"):
        for name in sorted(files):
            path = os.path.join(root, name)
            if not name.endswith(".sv") or name.endswith("_pkg.sv") or path in per_file:
                continue
            where = "no line or branch points" if path in compiled_files else "in no build"
            out(f"{path:44} {where}")
    return line_percent, branch_percent


def covergroup_bins(data_path):
    """Merged count of every covergroup bin, named group.point.bin."""
    bins = collections.OrderedDict()
    for fields, count in read_points(data_path):
        if "bin" not in fields:
            continue
        if fields.get("bin_type") in ("ignore", "illegal"):
            continue
        hierarchy = fields.get("h", "")
        parts = hierarchy.split(".")
        if len(parts) < 3:
            raise ReportError(f"{data_path}: cannot parse covergroup bin {hierarchy!r}")
        group = re.sub(r"^__vlAnonCG_", "", parts[-3])
        name = ".".join([group] + parts[-2:])
        bins[name] = bins.get(name, 0) + count
    return bins


def functional_report(bins, out):
    points = collections.OrderedDict()
    for name, count in bins.items():
        point, bin_name = name.rsplit(".", 1)
        points.setdefault(point, []).append((bin_name, count))
    hit = sum(1 for count in bins.values() if count)
    out(f"covergroup bins: {hit} hit, {len(bins) - hit} missed")
    for point, entries in points.items():
        point_hit = sum(1 for _, count in entries if count)
        out(f"  {point:50} {point_hit:4}/{len(entries):<4}")
        for bin_name, count in entries:
            if not count:
                out(f"    missed {bin_name}")


def plan_rows(plan_path):
    if not os.path.exists(plan_path):
        raise ReportError(f"no test plan {plan_path}, so its cover points cannot be reported")
    with open(plan_path) as handle:
        text = handle.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~^]{3,}\n|\Z)", text, re.M | re.S)
    if not section:
        raise ReportError(f"{plan_path}: no section 'Cover points'")
    rows = re.findall(r"^   \* - (.*?)\n     - (.*?)\n     - (.*?)\n     - (.*?)\n(?=   \* - |\s*$)",
                      section.group(1) + "\n", re.M | re.S)
    if len(rows) < 2 or " ".join(rows[0][3].split()) != "Covergroup bin":
        raise ReportError(f"{plan_path}: cannot parse the cover point table")
    return rows[1:]


def plan_report(plan_path, bins, waivers, passed_names, listed, out):
    """Each cover point of the test plan by its covergroup bins, or by its test where it has none.

    A reference names a bin (group.point.bin) or a whole coverpoint or cross (group.point), which
    counts as hit when every bin of it was hit."""
    rows = plan_rows(plan_path)
    counts = {"hit": 0, "missed": 0, "waived": 0, "by test": 0}
    failing = 0
    lines = []
    for point, _, tests, references in rows:
        point = " ".join(point.split())
        references = " ".join(references.split())
        names = re.findall(r"``(\w+)``", tests)
        if references == "none":
            missing = [name for name in names if name not in passed_names]
            if names and not missing:
                counts["by test"] += 1
                lines.append(f"  by test  {point} (no bin, {', '.join(names)} passed)")
            else:
                failing += 1
                counts["missed"] += 1
                why = ", ".join(f"{name} {'did not pass here' if name in listed else 'is not listed'}"
                                for name in missing) or "names no test"
                lines.append(f"  MISSED   {point} (no bin, {why})")
            continue
        wanted = []
        for reference in re.findall(r"``([\w.]+)``", references):
            if reference.count(".") == 2:
                if reference not in bins:
                    raise ReportError(f"{plan_path}: cover point '{point}' names {reference}, "
                                      "which is no covergroup bin")
                wanted.append(reference)
            else:
                found = [name for name in bins if name.rsplit(".", 1)[0] == reference]
                if not found:
                    raise ReportError(f"{plan_path}: cover point '{point}' names {reference}, "
                                      "which is no coverpoint or cross")
                wanted += found
        if not wanted:
            raise ReportError(f"{plan_path}: cannot parse the bins of cover point '{point}'")
        missed = [name for name in wanted if not bins[name]]
        unwaived = [name for name in missed if name not in waivers]
        if not missed:
            counts["hit"] += 1
            lines.append(f"  hit      {point}")
        elif not unwaived:
            counts["waived"] += 1
            lines.append(f"  waived   {point}: {', '.join(missed)} missed, each waived")
        else:
            failing += 1
            counts["missed"] += 1
            lines.append(f"  MISSED   {point}: {', '.join(unwaived)}")
    out(f"test plan cover points: {counts['hit']} hit, {counts['missed']} missed, "
        f"{counts['waived']} missed with a waiver, {counts['by test']} without a bin whose test "
        "passed")
    for line in lines:
        out(line)
    return failing


def load_times(paths):
    for path in paths:
        if not os.path.exists(path):
            continue
        times = {}
        with open(path) as handle:
            for raw in handle:
                words = raw.split()
                if len(words) == 2 and not raw.startswith("#") and words[1].isdigit():
                    times[words[0]] = int(words[1])
        return times
    return {}


def save_times(path, times):
    with open(path, "w") as handle:
        handle.write(TIMES_HEADER)
        for label in sorted(times, key=lambda name: (-times[name], name)):
            handle.write(f"{label} {times[label]}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--report-only", action="store_true",
                        help="report the runs of the last run in the build folder again")
    args = parser.parse_args()
    started = time.time()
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


def build_and_run(key, tests, args):
    """A unit build on one core, then its tests, as one task of the run pool."""
    result = build(key, tests[0], args)
    runs = [run(test, args) for test in tests] if result[1] else []
    return result, runs


def run_all(args, runnable, out):
    """Builds every configuration once and runs each test on its build."""
    builds = collections.OrderedDict()
    for test in runnable:
        builds.setdefault(build_key(test), []).append(test)
    times_path = os.path.join(args.build, TIMES_FILE)
    times = load_times([times_path, COMMITTED_TIMES])
    results = []
    compiled_files = set()
    failures = 0

    def built(result, tests):
        nonlocal failures, compiled_files
        key, ok, warnings, errors, seconds, log_path = result
        if ok:
            compiled_files |= source_files(build_command(key, tests[0], "", 1))
            out(f"BUILT {key} {seconds:.0f} s, {warnings} warnings ({log_path})")
            return True
        failures += 1
        out(f"BUILD FAILED {key} {seconds:.0f} s ({log_path})")
        for error in errors:
            out(f"  {error}")
        for test in tests:
            out(f"NOT RUN {label_of(test)}: its build failed")
        return False

    def finished(run_result):
        nonlocal failures
        test, label, passed, has_data, seconds, log_path, data_path = run_result
        times[label] = round(seconds)
        results.append((test, passed, data_path))
        if passed:
            out(f"PASS {label} {seconds:.0f} s")
        else:
            failures += 1
            note = "" if has_data else ", no coverage data"
            out(f"FAIL {label} {seconds:.0f} s{note} ({log_path})")

    # The top-level builds one after the other on every core, since most runs wait for them
    top_tests = []
    for key, tests in builds.items():
        if key in TOP_BUILDS and built(build(key, tests[0], args), tests):
            top_tests += tests

    # Then one task per core: the top-level runs, longest known first, and each unit build with
    # its runs
    def expected(label):
        return times.get(label, 0)

    tasks = [(expected(label_of(test)), "run", test) for test in top_tests]
    for key, tests in builds.items():
        if key not in TOP_BUILDS:
            tasks.append((sum(expected(label_of(t)) for t in tests) + expected(f"build:{key}"),
                          "unit", (key, tests)))
    tasks.sort(key=lambda task: -task[0])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for _, kind, item in tasks:
            if kind == "run":
                futures[pool.submit(run, item, args)] = (kind, item)
            else:
                futures[pool.submit(build_and_run, item[0], item[1], args)] = (kind, item)
        for future in concurrent.futures.as_completed(futures):
            kind, item = futures[future]
            if kind == "run":
                finished(future.result())
                continue
            result, runs = future.result()
            times[f"build:{item[0]}"] = round(result[4])
            if built(result, item[1]):
                for run_result in runs:
                    finished(run_result)
    save_times(times_path, times)
    return results, compiled_files, failures


def report(args, out):
    listed = load_list_parser()(args.list)
    tests = [t for t in listed if re.search(args.only, t["name"])]
    try:
        read_exclusions(args.exclusions)
    except (ReportError, OSError) as error:
        out(f"exclusions: {error}")
        return 1
    if not tests:
        out("no tests selected")
        return 1
    for test in tests:
        if test["build"] not in TOP_BUILDS and test["build"] not in UNIT_BUILDS \
                and test["build"] not in RUN_BUILD:
            out(f"unknown build {test['build']} for {test['name']}")
            return 1

    # Known issues stay out of the run
    runnable = []
    for test in tests:
        if test["known"]:
            out(f"SKIP {label_of(test)}: known issue: {test['known']}")
        else:
            runnable.append(test)

    results_path = os.path.join(args.build, "results.json")
    if args.report_only:
        # The runs of the last full run in this folder, reported again
        try:
            with open(results_path) as handle:
                saved = json.load(handle)
        except (OSError, ValueError) as error:
            out(f"no results of an earlier run: {error}")
            return 1
        by_label = {label_of(test): test for test in runnable}
        results = [(by_label[label], passed, data) for label, passed, data in saved["runs"]
                   if label in by_label]
        compiled_files = set(saved["compiled_files"])
        failures = saved["failures"]
        out(f"report of the runs in {results_path}, {failures} failures there")
    else:
        results, compiled_files, failures = run_all(args, runnable, out)
        with open(results_path, "w") as handle:
            json.dump({"runs": [(label_of(test), passed, data) for test, passed, data in results],
                       "compiled_files": sorted(compiled_files), "failures": failures}, handle)
    data_files = sorted(data_path for _, passed, data_path in results if passed)
    passed_names = {test["name"] for test, passed, _ in results if passed}
    if not data_files:
        out("no coverage data to report")
        return 1

    # Merge passing runs and report
    merged = os.path.join(args.build, "merged.dat")
    line_info = os.path.join(args.build, "line.info")
    branch_info = os.path.join(args.build, "branch.info")
    try:
        subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True,
                       stdout=subprocess.DEVNULL)
        for kind, info in (("line", line_info), ("branch", branch_info)):
            subprocess.run(["verilator_coverage", "--filter-type", kind, "--write-info", info,
                            merged], check=True, stdout=subprocess.DEVNULL)
        exclusions, waivers = read_exclusions(args.exclusions)
        out("")
        out(f"coverage of {len(data_files)} passing runs")
        line_percent, branch_percent = rtl_report(line_info, branch_info, exclusions,
                                                    compiled_files, out)
        for exclusion in exclusions:
            out(f"excluded {exclusion['file']}:{exclusion['first']}-{exclusion['last']} "
                f"({exclusion['points']} points): {exclusion['reason']}")
        out("")
        bins = covergroup_bins(merged)
        if not bins:
            raise ReportError("no covergroup bins in the merged data")
        functional_report(bins, out)
        for name, reason in waivers.items():
            if name not in bins:
                raise ReportError(f"waived bin {name} is no covergroup bin")
            out(f"waived {name} ({'hit' if bins[name] else 'missed'}): {reason}")
        out("")
        plan_missed = plan_report(args.plan, bins, waivers, passed_names,
                                  {t["name"] for t in listed}, out)
    except (ReportError, subprocess.CalledProcessError, OSError) as error:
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


if __name__ == "__main__":
    sys.exit(main())
