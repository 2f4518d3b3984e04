#!/usr/bin/env python3
"""Range of each MEASURE figure over the logs of a test or regression folder."""
import argparse
import glob
import os
import re
from collections import defaultdict

MEASURE = re.compile(r"^MEASURE (\S+) (\S+) (\S+)(?: (\S+))?")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="folder of run logs, e.g. build/regress/logs")
    parser.add_argument("--only", default=".", help="regular expression on figure names")
    args = parser.parse_args()

    values = defaultdict(list)
    targets = {}
    described = defaultdict(int)
    logs = sorted(glob.glob(os.path.join(args.folder, "*.log")))
    if not logs:
        raise SystemExit(f"no logs in {args.folder}")
    for path in logs:
        test = os.path.basename(path)[:-len(".log")]
        for line in open(path, errors="replace"):
            match = MEASURE.match(line)
            if not match or not re.search(args.only, match.group(1)):
                continue
            name = re.sub(r"_port\d$", "", match.group(1))
            try:
                value = float(match.group(2))
            except ValueError:
                # Lines of named fields, such as the flit counts of uc1_long, are only counted
                described[name] += 1
                continue
            values[name].append((value, test))
            targets[name] = (match.group(3), match.group(4) or "")

    print(f"{'figure':50} {'values':>6} {'lowest':>10} {'highest':>10}  unit, target, lowest run")
    for name in sorted(values):
        lowest = min(values[name])
        highest = max(values[name])
        unit, target = targets[name]
        print(f"{name:50} {len(values[name]):6} {lowest[0]:10g} {highest[0]:10g}  "
              f"{unit} {target} {lowest[1]}")
    for name in sorted(described):
        print(f"{name:50} {described[name]:6} lines of named fields, not summarized")


main()
