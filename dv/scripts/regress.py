#!/usr/bin/env python3
"""Run the random tests of the test lists over new seeds and list every failing run."""
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

# Stimulus fixed whatever the seed
DIRECTED = {("codec_vectors", "default"), ("codec_vectors", "lite"), ("error", "unit"),
            ("link", "unit")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command that compiles and runs")
    parser.add_argument("--cache-option", default="",
                        help="simulator options that keep the compiled design, {dir} is replaced")
    parser.add_argument("--random-start", default="")
    parser.add_argument("--lists", nargs="+", default=["dv/tests/list.txt", "dv/tests/regress.txt"])
    parser.add_argument("--listed", nargs="*", default=["dv/tests/regress.txt"],
                        help="lists whose runs also run on their own seeds")
    parser.add_argument("--out", default="build/regress")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--builds", default="", help="regular expression on build names")
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--seed-base", type=int, default=5000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    listed = []
    for path in args.lists:
        listed += run_tests.parse_list(path)

    seeds = run_tests.new_seeds(listed, args.seed_base, args.seeds)

    pairs = []
    for test in listed:
        pair = (test["name"], test["build"])
        if pair in DIRECTED or pair in pairs:
            continue
        if re.search(args.only, test["name"]) and re.search(args.builds, test["build"]):
            pairs.append(pair)
    if not pairs:
        sys.exit("no tests selected")

    logs = os.path.join(args.out, "logs")
    os.makedirs(logs, exist_ok=True)
    args.sim = run_tests.add_cache(args, os.path.join(args.out, "cache"))
    args.logs = logs

    # The listed runs of the regression list first, then seed-major order, so that an early stop
    # still has every test on the first seeds
    runs = [test for path in args.listed for test in run_tests.parse_list(path)
            if re.search(args.only, test["name"]) and re.search(args.builds, test["build"])]
    runs += [{"name": name, "build": build, "seed": seed, "known": None}
             for seed in seeds for name, build in pairs]

    print(f"regress: {len(runs) - len(pairs) * len(seeds)} listed runs, then {len(pairs)} tests on "
          f"seeds {', '.join(map(str, seeds))}, {len(runs)} runs on {args.jobs} jobs", flush=True)
    failed = []
    known = 0
    results_path = os.path.join(args.out, "results.txt")
    with open(results_path, "w") as results:
        def finished(index, future):
            nonlocal known
            test = runs[index]
            try:
                _, _, ok, seconds, log_path, cpu_seconds = future.result()
            except Exception as problem:  # a run that cannot start is a failure too
                ok, seconds, log_path, cpu_seconds = False, 0, f"not started: {problem}", 0
            verdict = "PASS" if ok else "KNOWN" if test["known"] else "FAIL"
            results.write(f"{verdict} {test['name']} {test['build']} "
                          f"{test['seed']} {seconds:.0f} {cpu_seconds:.0f} {log_path}\n")
            results.flush()
            if verdict == "KNOWN":
                known += 1
                print(f"KNOWN {test['name']} build {test['build']} seed {test['seed']}: "
                      f"{test['known']} ({log_path})", flush=True)
            elif not ok:
                failed.append(test)
                print(f"FAIL {test['name']} build {test['build']} seed {test['seed']} "
                      f"({log_path})", flush=True)

        run_tests.run_all(runs, args, finished)

    print(f"regress: {len(runs)} runs, {len(runs) - len(failed) - known} passed, {len(failed)} failed, "
          f"{known} known issues failing as listed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
