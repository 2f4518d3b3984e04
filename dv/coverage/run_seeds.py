#!/usr/bin/env python3
"""Chosen top-level tests on new seeds under Verilator, on one build of the default top level."""
import argparse
import concurrent.futures
import importlib.util
import os
import re
import sys


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    coverage = load("ikr_run_coverage", os.path.join("dv", "coverage", "run_coverage.py"))
    tests_module = load("ikr_run_tests", os.path.join("dv", "scripts", "run_tests.py"))
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", nargs="+", default=["dv/tests/list.txt", "dv/tests/regress.txt"])
    parser.add_argument("--build", default="build/verilator")
    parser.add_argument("--only", required=True, help="regular expression on test names")
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--seed-base", type=int, default=5000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    # Verilator stops at the first $error, and a run that misses its share would print no slot
    # lines after it, so every run goes on to its end
    args.plusargs = ["+verilator+error+limit+1000"]

    # The same seeds as the simulator's regression
    listed = []
    for path in args.lists:
        listed += tests_module.parse_list(path)
    seeds = tests_module.new_seeds(listed, args.seed_base, args.seeds)
    names = sorted({t["name"] for t in listed if t["build"] == "default" and
                    re.search(args.only, t["name"])})
    if not names:
        sys.exit("no tests selected")

    for folder in ("obj", "logs", "data"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    runs = [{"name": name, "build": "default", "seed": seed, "known": None}
            for seed in seeds for name in names]
    print(f"verilator seeds: {', '.join(names)} on seeds {', '.join(map(str, seeds))}",
          flush=True)

    # One build of the default top level, on the jobs given
    ok, lines = coverage.build("default", runs[0], args, args.jobs)
    print("\n".join(lines), flush=True)
    if not ok:
        return 1

    failed = 0
    with open(os.path.join(args.build, "results.txt"), "w") as results, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, passed, _, line in pool.map(lambda test: coverage.run(test, args), runs):
            failed += not passed
            results.write(line + "\n")
            print(line, flush=True)
    print(f"verilator seeds: {len(runs)} runs, {len(runs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
