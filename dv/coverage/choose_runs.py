#!/usr/bin/env python3
"""Mark the listed runs that make coverage can leave out, from the data of a run of every listed run."""
import argparse
import collections
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_coverage  # noqa: E402
from run_coverage import run_tests  # noqa: E402

# A covergroup bin that a cover point of the test plan names stays hit by two of the chosen runs
# where several runs hit it, so that a small change to one test does not fail make coverage. Any
# other line, branch or bin needs one, because a second run that hits it adds nothing to the
# figures.
PLAN_HITS = 2
OTHER_HITS = 1


def points_of(path):
    """RTL line and branch points of each module and covergroup bins that a data file hits."""
    hits = set()
    with open(path, encoding="utf-8", errors="replace") as handle:
        if not handle.readline().startswith("# SystemC::Coverage"):
            raise run_coverage.ReportError(f"{path}: not a coverage data file")
        for number, raw in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", raw)
            if not match:
                raise run_coverage.ReportError(f"{path}:{number}: cannot parse point")
            if match.group(2) == "0":
                continue
            fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01") if pair)
            if "bin" in fields:
                parts = fields.get("h", "").split(".")
                if fields.get("bin_type") not in ("ignore", "illegal") and len(parts) >= 3:
                    hits.add(("bin", re.sub(r"^__vlAnonCG_", "", parts[-3]), parts[-2], parts[-1]))
            elif fields.get("f", "").startswith("rtl/"):
                hits.add(tuple(fields.get(key, "") for key in ("t", "f", "l", "n", "o", "S", "page")))
    return hits


def seconds_of(path, pattern):
    """Processor seconds that a log line gives, or the wall seconds of an older log."""
    with open(path, errors="replace") as handle:
        match = re.search(pattern, handle.read())
    if not match:
        raise run_coverage.ReportError(f"{path}: no time found")
    return float(match.group(2) or match.group(1))


def choose(listed, args):
    runs = {}
    for test in listed:
        if test["known"]:
            continue
        stem = f"{test['name']}_{test['build']}_{test['seed']}"
        data = os.path.join(args.build, "data", stem + ".dat")
        if not os.path.exists(data):
            raise run_coverage.ReportError(f"no data of {run_coverage.label_of(test)} in {args.build}: "
                                           "run make coverage COVERAGE_ALL=1 first")
        cost = seconds_of(os.path.join(args.build, "logs", stem + ".log"),
                          r"exit code 0 after (\d+) s(?:, (\d+) CPU s)?")
        runs[stem] = {"test": test, "points": points_of(data), "cost": max(cost, 1.0),
                      "build": run_coverage.build_key(test)}

    builds = {}
    with open(os.path.join(args.build, "summary.txt")) as handle:
        for key, wall, cpu in re.findall(r"^BUILT (\S+) (\d+) s(?:, (\d+) CPU s)?", handle.read(), re.M):
            builds[key] = float(cpu or wall)

    # Tests of the cover points without a bin must pass here, so the cheapest run of each is taken
    needed_names = set()
    plan_bins = set()
    for _, _, tests, references in run_coverage.plan_rows(args):
        if references == "none":
            needed_names.update(re.findall(r"``(\w+)``", tests))
        else:
            plan_bins.update(tuple(name.split(".")) for name in re.findall(r"``([\w.]+)``", references))

    def keep_hits(point):
        named = point[0] == "bin" and (point[1:4] in plan_bins or point[1:3] in plan_bins)
        return PLAN_HITS if named else OTHER_HITS

    hits = collections.Counter(point for run in runs.values() for point in run["points"])
    wanted = {point: min(keep_hits(point), count) for point, count in hits.items()}
    chosen, built = [], set(run_coverage.TOP_BUILDS)

    def take(stem):
        chosen.append(stem)
        built.add(runs[stem]["build"])
        for point in runs[stem]["points"]:
            wanted[point] -= 1

    for name in sorted(needed_names):
        named = [stem for stem in runs if runs[stem]["test"]["name"] == name]
        if named:
            take(min(named, key=lambda stem: runs[stem]["cost"]))

    def gain(stem):
        return sum(1 for point in runs[stem]["points"] if wanted[point] > 0)

    def cost(stem):
        build = runs[stem]["build"]
        return runs[stem]["cost"] + (0 if build in built else builds.get(build, 0))

    # Greedy: the run with the most wanted points for its cost, its build included, until none is left
    while True:
        open_runs = [stem for stem in runs if stem not in chosen and gain(stem)]
        if not open_runs:
            break
        take(max(open_runs, key=lambda stem: (gain(stem) / cost(stem), stem)))
    return set(chosen), runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--write", action="store_true", help="rewrite the marks in the list")
    args = parser.parse_args()
    try:
        chosen, runs = choose(run_tests.parse_list(args.list), args)
    except (run_coverage.ReportError, OSError) as error:
        print(error)
        return 1

    lines = []
    with open(args.list) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            fields = line.split()
            if not fields or fields[0].startswith("#") or "known-issue:" in line:
                lines.append(line)
                continue
            stem = "_".join(fields[:3])
            marks = [mark for mark in fields[3:] if mark != "no-coverage"]
            lines.append(" ".join(fields[:3] + ([] if stem in chosen else ["no-coverage"]) + marks))
    total = sum(run["cost"] for run in runs.values())
    kept = sum(runs[stem]["cost"] for stem in chosen)
    print(f"{len(chosen)} of {len(runs)} runs kept, {kept / 60:.1f} of {total / 60:.1f} minutes of runs")
    if args.write:
        with open(args.list, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    else:
        print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
