#!/usr/bin/env python3
"""Run the CI stages one after the other and print the wall and processor time of each."""
import argparse
import ctypes
import os
import resource
import subprocess
import sys
import time

PR_SET_CHILD_SUBREAPER = 36


def adopt_orphans():
    # A run killed by its process group leaves its own children to the nearest subreaper. We become
    # that reaper, so that their processor time is counted in the stage that started them.
    try:
        ctypes.CDLL(None, use_errno=True).prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)
    except (OSError, AttributeError):
        pass


def reap_orphans():
    while True:
        try:
            pid, _ = os.waitpid(-1, os.WNOHANG)
        except ChildProcessError:
            return
        if pid == 0:
            return


def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def minutes(seconds):
    return f"{seconds / 60:7.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--make", default="make")
    parser.add_argument("stages", nargs="+")
    args = parser.parse_args()
    adopt_orphans()

    results = []
    failed = None
    for stage in args.stages:
        print(f"==== {stage}", flush=True)
        wall, cpu = time.monotonic(), children_cpu()
        code = subprocess.run([args.make, "--no-print-directory", stage]).returncode
        reap_orphans()
        results.append((stage, time.monotonic() - wall, children_cpu() - cpu, code))
        if code != 0:
            failed = stage
            break

    # Stage costs, also when a stage failed
    print("")
    print(f"{'stage':10} {'wall min':>8} {'CPU min':>8}  result")
    for stage, wall, cpu, code in results:
        print(f"{stage:10} {minutes(wall):>8} {minutes(cpu):>8}  {'passed' if code == 0 else f'FAILED, exit {code}'}")
    for stage in args.stages[len(results):]:
        print(f"{stage:10} {'':>8} {'':>8}  not run")
    print(f"{'total':10} {minutes(sum(r[1] for r in results)):>8} {minutes(sum(r[2] for r in results)):>8}"
          f"  on {os.cpu_count()} cores, user and system time of every child")
    print(f"stages: {len(results) - bool(failed)} passed, {bool(failed) + len(args.stages) - len(results)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
