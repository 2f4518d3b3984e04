#!/usr/bin/env python3
"""Line, branch and covergroup coverage of the listed tests, built and run under Verilator."""
import argparse
import collections
import concurrent.futures
import importlib.util
import os
import re
import subprocess
import sys
import time

TARGET_PERCENT = 90.0
TOP_BUILDS = {"default": [], "lite": ["-DIKR_LITE"]}
UNIT_BUILDS = {"unit": [], "unit_lite": ["-GLite=1"]}

# Verilator options for every build. The testbench carries width and side-effect warnings that
# the simulator accepts, so -Wno-fatal keeps them from stopping the build. They stay in each
# build log and their count is printed, and the RTL itself is held to -Wall by the lint target.
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps",
    "-Wno-fatal",
]


class ReportError(Exception):
    pass


def load_list_parser():
    path = os.path.join("dv", "scripts", "run_tests.py")
    spec = importlib.util.spec_from_file_location("ikr_run_tests", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.parse_list


def build_key(test):
    if test["build"] in UNIT_BUILDS:
        return f"{test['name']}_{test['build']}"
    return test["build"]


def build_command(test, obj_dir, jobs):
    command = ["verilator"] + VERILATOR_OPTIONS + ["-j", str(jobs), "--Mdir", obj_dir, "-o", "Vtb"]
    if test["build"] in UNIT_BUILDS:
        unit = test["name"]
        return command + UNIT_BUILDS[test["build"]] + [
            "--top-module", f"ikr_{unit}_tb", "-f", f"dv/unit/{unit}/files.f"]
    return command + TOP_BUILDS[test["build"]] + [
        "--top-module", "ikr_tb", "-f", f"rtl/ikr_{test['build']}.f", "-f", "dv/tb/files.f"]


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
    start = time.time()
    with open(log_path, "w") as log:
        code = subprocess.run(build_command(test, obj_dir, args.build_jobs), stdout=log,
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
    label = f"{test['name']}[{test['build']},{test['seed']}]"
    stem = f"{test['name']}_{test['build']}_{test['seed']}"
    log_path = os.path.join(args.build, "logs", stem + ".log")
    data_path = os.path.join(args.build, "data", stem + ".dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    command = [os.path.join(args.build, "obj", key, "Vtb"), f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data_path}"]
    if test["build"] not in UNIT_BUILDS:
        command.append(f"+test={test['name']}")
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=args.timeout, text=True, errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += f"\nwall-clock limit of {args.timeout} s reached\n"
        code = -1
    with open(log_path, "w") as log:
        log.write(output)

    # Same pass rule as the test runner
    if test["build"] in UNIT_BUILDS:
        summary = re.findall(r"^(\d+) passed, (\d+) failed", output, re.M)
        passed = code == 0 and bool(summary) and summary[-1][1] == "0" and summary[-1][0] != "0"
    else:
        passed = code == 0 and re.search(rf"^TEST {re.escape(test['name'])} PASSED$", output,
                                         re.M) is not None and "FAILED" not in output
    has_data = os.path.exists(data_path)
    return test, label, passed and has_data, has_data, time.time() - start, log_path, data_path


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)", line)
            if not match:
                raise ReportError(f"{path}:{number}: expected 'rtl/FILE:FIRST[-LAST] reason'")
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
    return exclusions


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


def functional_report(data_path, out):
    groups = collections.OrderedDict()
    covers = []
    for fields, count in read_points(data_path):
        kind = fields.get("t")
        if kind == "covergroup":
            hierarchy = fields.get("h", "")
            parts = hierarchy.split(".", 2)
            if len(parts) != 3 or "bin" not in fields:
                raise ReportError(f"{data_path}: cannot parse covergroup bin {hierarchy!r}")
            group, point, bin_name = parts
            name = f"{group}.{point}"
            entry = groups.setdefault(name, {"hit": 0, "missed": []})
            if count:
                entry["hit"] += 1
            else:
                entry["missed"].append(bin_name)
        elif kind == "user":
            where = f"{fields.get('f', '?')}:{fields.get('l', '?')}"
            covers.append((where, fields.get("h", ""), count))

    total_hit = sum(entry["hit"] for entry in groups.values())
    total_bins = total_hit + sum(len(entry["missed"]) for entry in groups.values())
    out(f"covergroup bins: {total_hit} hit, {total_bins - total_hit} missed")
    for name, entry in groups.items():
        bins = entry["hit"] + len(entry["missed"])
        out(f"  {name:50} {entry['hit']:4}/{bins:<4}")
        for bin_name in entry["missed"]:
            out(f"    missed {bin_name}")
    if covers:
        hit = sum(1 for cover in covers if cover[2])
        out(f"cover properties: {hit} hit, {len(covers) - hit} missed")
        for where, hierarchy, count in sorted(covers):
            out(f"  {'hit   ' if count else 'missed'} {where} {hierarchy} {count}")
    return total_bins


def plan_report(plan_path, passed_names, listed, out):
    """Cover points of the test plan, each reached when every test it names passed here."""
    if not os.path.exists(plan_path):
        raise ReportError(f"no test plan {plan_path}, so its cover points cannot be reported")
    with open(plan_path) as handle:
        text = handle.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~^]{3,}\n|\Z)", text, re.M | re.S)
    if not section:
        raise ReportError(f"{plan_path}: no section 'Cover points'")
    rows = re.findall(r"^   \* - (.*?)\n     - (.*?)\n     - (.*?)\n(?=   \* - |\s*$|\S)",
                      section.group(1) + "\n", re.M | re.S)
    if len(rows) < 2:
        raise ReportError(f"{plan_path}: cannot parse the cover point table")
    reached = missed = 0
    lines = []
    for point, _, tests in rows[1:]:
        point = " ".join(point.split())
        names = re.findall(r"``(\w+)``", tests)
        if not names:
            lines.append(f"  unmeasured {point} (names no test: {' '.join(tests.split())})")
            continue
        missing = [name for name in names if name not in passed_names]
        if missing:
            missed += 1
            why = ", ".join(f"{name} {'did not pass here' if name in listed else 'is not listed'}"
                            for name in missing)
            lines.append(f"  missed  {point} ({why})")
        else:
            reached += 1
            lines.append(f"  reached {point}")
    unmeasured = len(rows) - 1 - reached - missed
    out(f"test plan cover points: {reached} reached, {missed} missed, {unmeasured} name no test")
    for line in lines:
        out(line)
    return missed + unmeasured


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--min", type=float, default=0.0,
                        help="fail below this line or branch percentage")
    args = parser.parse_args()
    args.build_jobs = max(1, args.jobs // 2)
    started = time.time()
    for folder in ("obj", "logs", "data"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    with open(os.path.join(args.build, "summary.txt"), "w") as summary:
        def out(text):
            print(text, flush=True)
            summary.write(text + "\n")
        status = report(args, out)
        out(f"wall time {time.time() - started:.0f} s")
    return status


def report(args, out):
    failures = 0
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
        if test["build"] not in TOP_BUILDS and test["build"] not in UNIT_BUILDS:
            out(f"unknown build {test['build']} for {test['name']}")
            return 1

    # Known issues stay out of the run
    runnable = []
    for test in tests:
        if test["known"]:
            out(f"SKIP {test['name']}[{test['build']},{test['seed']}]: known issue: {test['known']}")
        else:
            runnable.append(test)

    # One executable per build, the top-level builds first, and each build's tests as it is ready
    builds = collections.OrderedDict()
    for test in sorted(runnable, key=lambda t: t["build"] in UNIT_BUILDS):
        builds.setdefault(build_key(test), test)
    data_files = []
    passed_names = set()
    compiled_files = set()
    not_run = 0
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(4, args.jobs)))
    test_pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    pending = [build_pool.submit(build, key, test, args) for key, test in builds.items()]
    runs = []
    for future in concurrent.futures.as_completed(pending):
        key, ok, warnings, errors, seconds, log_path = future.result()
        tests_of_build = [t for t in runnable if build_key(t) == key]
        if ok:
            compiled_files |= source_files(build_command(tests_of_build[0], "", 1))
            out(f"BUILT {key} {seconds:.0f} s, {warnings} warnings ({log_path})")
            runs += [test_pool.submit(run, t, args) for t in tests_of_build]
        else:
            failures += 1
            not_run += len(tests_of_build)
            out(f"BUILD FAILED {key} {seconds:.0f} s ({log_path})")
            for error in errors:
                out(f"  {error}")
    build_pool.shutdown()
    for future in concurrent.futures.as_completed(runs):
        test, label, passed, has_data, seconds, log_path, data_path = future.result()
        if passed:
            data_files.append(data_path)
            passed_names.add(test["name"])
            out(f"PASS {label} {seconds:.0f} s")
        else:
            failures += 1
            note = "" if has_data else ", no coverage data"
            out(f"FAIL {label} {seconds:.0f} s{note} ({log_path})")
    test_pool.shutdown()
    if not_run:
        out(f"NOT RUN {not_run} tests of builds that failed")

    if not data_files:
        out("no coverage data to report")
        return 1

    # Merge passing runs and report
    merged = os.path.join(args.build, "merged.dat")
    line_info = os.path.join(args.build, "line.info")
    branch_info = os.path.join(args.build, "branch.info")
    try:
        subprocess.run(["verilator_coverage", "--write", merged] + sorted(data_files), check=True,
                       stdout=subprocess.DEVNULL)
        for kind, info in (("line", line_info), ("branch", branch_info)):
            subprocess.run(["verilator_coverage", "--filter-type", kind, "--write-info", info,
                            merged], check=True, stdout=subprocess.DEVNULL)
        exclusions = read_exclusions(args.exclusions)
        out("")
        out(f"coverage of {len(data_files)} passing runs")
        line_percent, branch_percent = rtl_report(line_info, branch_info, exclusions,
                                                    compiled_files, out)
        for exclusion in exclusions:
            out(f"excluded {exclusion['file']}:{exclusion['first']}-{exclusion['last']} "
                f"({exclusion['points']} points): {exclusion['reason']}")
        out("")
        functional_report(merged, out)
        out("")
        plan_missed = plan_report(args.plan, passed_names, {t["name"] for t in listed}, out)
    except (ReportError, subprocess.CalledProcessError, OSError) as error:
        out(f"report failed: {error}")
        return 1

    out("")
    if min(line_percent, branch_percent) < TARGET_PERCENT or plan_missed:
        out(f"coverage below target: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
            f"target {TARGET_PERCENT:.0f}%, {plan_missed} test plan cover points not reached")
    if min(line_percent, branch_percent) < args.min:
        out(f"coverage below the set minimum of {args.min:.1f}%")
        failures += 1
    out(f"{failures} failures" if failures else "every build and run passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
