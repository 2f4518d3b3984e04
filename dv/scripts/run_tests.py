#!/usr/bin/env python3
"""Run the listed tests in parallel and print one result line per test."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

UNIT_BUILDS = {"unit": [], "unit_lite": ["-GLite=1"]}

# The proofs' checkers, bound at full size, in the top-level runs marked checkers
CHECKERS = "formal/ikr_port_checkers.f"
MARKS = ("no-coverage", "checkers")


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
            marks = fields[3:]
            if len(fields) < 3 or not fields[2].isdigit() or len(set(marks)) != len(marks) \
                    or any(mark not in MARKS for mark in marks) \
                    or ("checkers" in marks and fields[1] in UNIT_BUILDS):
                sys.exit(f"{path}:{number}: expected 'name build seed [no-coverage] [checkers]', "
                         f"checkers on a top-level build only, got {raw.strip()!r}")
            name, build, seed = fields[:3]
            tests.append({"name": name, "build": build, "seed": int(seed), "known": known,
                          "coverage": "no-coverage" not in marks, "checkers": "checkers" in marks})
    return tests


def compile_key(test):
    # The random start state is a compile option, so each of its seeds builds anew
    if test["build"] in UNIT_BUILDS:
        return (test["build"], test["name"])
    if test["build"] == "random":
        return ("random", test["seed"], test.get("checkers", False))
    return (test["build"], test.get("checkers", False))


def new_seeds(listed, base, count):
    """Count seeds from base that no listed run uses, so a new run never repeats a listed case."""
    used = {t["seed"] for t in listed}
    seeds = []
    seed = base
    while len(seeds) < count:
        if seed not in used:
            seeds.append(seed)
        seed += 1
    return seeds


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
    checkers = ["-f", CHECKERS] if test.get("checkers") else []
    return sim + defines + ["-f", f"rtl/ikr_{rtl_build}.f", "-f", "dv/tb/files.f"] + checkers + [
        "--top", "ikr_tb", "--seed", str(test["seed"]), f"+test={test['name']}"]


def passed(test, code, output):
    if test["build"] in UNIT_BUILDS:
        summary = re.findall(r"^(\d+) passed, (\d+) failed", output, re.M)
        return code == 0 and bool(summary) and summary[-1][1] == "0" and summary[-1][0] != "0"
    return code == 0 and re.search(rf"^TEST {re.escape(test['name'])} PASSED$", output, re.M) \
        is not None and "FAILED" not in output


def run_measured(command, log_path, timeout, cwd=None, env=None):
    """Exit code (-1 at the time limit, if one is given), output and processor seconds of one command."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, env=env,
                                   start_new_session=True)
    expired = threading.Event()
    lock = threading.Lock()
    reaped = False

    def expire():
        with lock:
            if not reaped:
                expired.set()
                os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    try:
        # wait4 instead of Popen.wait, because it also returns the processor time of the run
        _, status, usage = os.wait4(process.pid, 0)
        with lock:
            reaped = True
    finally:
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    with open(log_path, errors="replace") as log:
        output = log.read()
    code = process.returncode
    if expired.is_set():
        output += f"\nwall-clock limit of {timeout} s reached\n"
        with open(log_path, "a") as log:
            log.write(f"\nwall-clock limit of {timeout} s reached\n")
        code = -1
    return code, output, usage.ru_utime + usage.ru_stime


def on_cpu(cpu, command):
    # The simulator spreads helper threads over every core it may use, which cost about twice the
    # processor time of a run held to one core for little gain in wall time
    return command if cpu is None else ["taskset", "--cpu-list", str(cpu)] + command


def run(test, args, cpu=None):
    label = f"{test['name']}[{test['build']},{test['seed']}]"
    log_path = os.path.join(args.logs, label.replace("[", "_").replace("]", "").replace(",", "_") + ".log")
    start = time.time()
    code, output, cpu_seconds = run_measured(on_cpu(cpu, command_for(test, args)), log_path, args.timeout)
    return test, label, passed(test, code, output), time.time() - start, log_path, cpu_seconds


def job_cpus(jobs):
    """One core for each parallel job, from the cores this process may use, shared when too few.

    The first core depends on the process id, so that runners started side by side on a shared
    machine spread over its cores."""
    if not shutil.which("taskset"):
        sys.exit("missing tool: taskset")
    cores = sorted(os.sched_getaffinity(0))
    first = os.getpid() % len(cores)
    return [cores[(first + slot) % len(cores)] for slot in range(jobs)]


def run_all(tests, args, finished):
    """Runs the tests in list order, but the first run of each build compiles it into the cache
    and the others of that build wait for it.

    finished(index, future) is called in this thread as each run ends."""
    groups = {}
    for index, test in enumerate(tests):
        groups.setdefault(compile_key(test), []).append(index)
    waiting = {group[0]: group[1:] for group in groups.values()}
    ready = sorted(waiting)
    running = {}
    free = job_cpus(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while ready or running:
            while ready and len(running) < args.jobs:
                index = ready.pop(0)
                cpu = free.pop(0)
                running[pool.submit(run, tests[index], args, cpu)] = (index, cpu)
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                index, cpu = running.pop(future)
                free.append(cpu)
                ready = sorted(ready + waiting.pop(index, []))
                finished(index, future)


def add_cache(args, cache):
    """Simulator command with the cache option, on an emptied cache folder."""
    if not args.cache_option:
        return args.sim
    shutil.rmtree(cache, ignore_errors=True)
    os.makedirs(cache, exist_ok=True)
    return f"{args.sim} {args.cache_option.replace('{dir}', cache)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command that compiles and runs")
    parser.add_argument("--cache-option", default="",
                        help="simulator options that keep the compiled design, {dir} is replaced")
    parser.add_argument("--cache", default="build/tests_cache", help="folder of the compiled designs")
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
    args.sim = add_cache(args, args.cache)

    # Results in list order, each as soon as it and every one above it has ended
    results = [None] * len(tests)
    counts = {"passed": 0, "failed": 0, "known": 0}
    printed = 0
    cpu_total = 0.0
    table = open(os.path.join(args.logs, "results.txt"), "w")

    def finished(index, future):
        nonlocal printed, cpu_total
        results[index] = future.result()
        while printed < len(tests) and results[printed]:
            test, label, ok, seconds, log_path, cpu_seconds = results[printed]
            printed += 1
            cpu_total += cpu_seconds
            times = f"{seconds:.0f} s, {cpu_seconds:.0f} CPU s"
            if ok:
                counts["passed"] += 1
                verdict = "PASS"
                note = "  (listed as a known issue, now passes)" if test["known"] else ""
                print(f"PASS {label} {times}{note}", flush=True)
            elif test["known"]:
                counts["known"] += 1
                verdict = "KNOWN"
                print(f"KNOWN {label} {times}: {test['known']} ({log_path})", flush=True)
            else:
                counts["failed"] += 1
                verdict = "FAIL"
                print(f"FAIL {label} {times} ({log_path})", flush=True)
            table.write(f"{verdict} {label} {seconds:.1f} {cpu_seconds:.1f}\n")
            table.flush()

    run_all(tests, args, finished)
    table.close()
    print(f"known issues failing as listed: {counts['known']}")
    print(f"processor time of the runs: {cpu_total / 60:.1f} minutes")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
