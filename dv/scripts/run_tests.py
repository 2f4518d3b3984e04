#!/usr/bin/env python3
"""Run the listed tests in parallel and print one result line per test."""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

UNIT_BUILDS = {"unit": [], "unit_lite": ["-GLite=1"]}


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            known = None
            if "known-issue:" in line:
                line, known = line.split("known-issue:", 1)
                known = known.strip()
                line = line.strip()
            fields = line.split()
            if len(fields) != 3:
                sys.exit(f"{path}:{number}: expected 'name build seed', got {raw.strip()!r}")
            name, build, seed = fields
            tests.append({"name": name, "build": build, "seed": int(seed), "known": known})
    return tests


def command_for(test, args):
    sim = shlex.split(args.sim)
    if test["build"] in UNIT_BUILDS:
        unit = test["name"]
        return sim + UNIT_BUILDS[test["build"]] + [
            "-f", f"dv/unit/{unit}/files.f", "--top", f"ikr_{unit}_tb", "--seed", str(test["seed"])]
    defines = ["-DIKR_LITE"] if test["build"] == "lite" else []
    rtl_build = test["build"]
    if test["build"] == "random":
        # Default build from a random start state, drawn from the test's seed
        defines = shlex.split(args.random_start.replace("{seed}", str(test["seed"])))
        rtl_build = "default"
    return sim + defines + ["-f", f"rtl/ikr_{rtl_build}.f", "-f", "dv/tb/files.f",
                            "--top", "ikr_tb", "--seed", str(test["seed"]),
                            f"+test={test['name']}"]


def run(test, args):
    label = f"{test['name']}[{test['build']},{test['seed']}]"
    log_path = os.path.join(args.logs, label.replace("[", "_").replace("]", "").replace(",", "_") + ".log")
    start = time.time()
    try:
        result = subprocess.run(command_for(test, args), stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=args.timeout, text=True)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\nwall-clock limit of {args.timeout} s reached\n"
        code = -1
    with open(log_path, "w") as log:
        log.write(output)
    if test["build"] in UNIT_BUILDS:
        summary = re.findall(r"^(\d+) passed, (\d+) failed", output, re.M)
        passed = code == 0 and bool(summary) and summary[-1][1] == "0" and summary[-1][0] != "0"
    else:
        passed = code == 0 and re.search(rf"^TEST {re.escape(test['name'])} PASSED$", output, re.M) \
            is not None and "FAILED" not in output
    return test, label, passed, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command that compiles and runs")
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--random-start", default="",
                        help="simulator options for a random start state, {seed} is replaced")
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    tests = [t for t in parse_list(args.list) if re.search(args.only, t["name"])]
    if not tests:
        sys.exit("no tests selected")

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, label, ok, seconds, log_path in pool.map(lambda t: run(t, args), tests):
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if test["known"] else ""
                print(f"PASS {label} {seconds:.0f} s{note}", flush=True)
            elif test["known"]:
                known_failed += 1
                print(f"KNOWN {label} {seconds:.0f} s: {test['known']} ({log_path})", flush=True)
            else:
                failed += 1
                print(f"FAIL {label} {seconds:.0f} s ({log_path})", flush=True)

    print(f"known issues failing as listed: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
