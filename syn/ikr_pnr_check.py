#!/usr/bin/env python3
"""Layout sign-off gate: reads each unit's signoff.rpt and fails on any miss or missing figure."""
import sys

RULES = {
    "cells": lambda value: value > 0,
    "slack WC setup": lambda value: value >= 0,
    "slack WC hold": lambda value: value >= 0,
    "slack BC setup": lambda value: value >= 0,
    "slack BC hold": lambda value: value >= 0,
    "slew_violations WC": lambda value: value == 0,
    "slew_violations BC": lambda value: value == 0,
    "capacitance_violations WC": lambda value: value == 0,
    "capacitance_violations BC": lambda value: value == 0,
    "fanout_violations WC": lambda value: value == 0,
    "fanout_violations BC": lambda value: value == 0,
    "unrouted_nets": lambda value: value == 0,
    "route_violations": lambda value: value == 0,
    "equivalence_exit": lambda value: value == 0,
    "wall_s": lambda value: value >= 0,
}
IGNORED = ("area", "register_area", "macros", "macro_area")

failed = False
for path in sys.argv[1:]:
    figures, misses = {}, []
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        lines, misses = [], [f"no report ({error.strerror})"]
    for line in lines:
        key, _, value = line.rpartition(" ")
        try:
            figures[key] = float(value)
        except ValueError:
            misses.append(f"unparsed line '{line}'")
    for key, rule in RULES.items():
        if key not in figures:
            misses.append(f"{key} missing")
        elif not rule(figures[key]):
            misses.append(f"{key} {figures[key]:g}")
    misses += [f"unknown figure {key}" for key in figures if key not in RULES and key not in IGNORED]
    print(f"{path}: {'pass' if not misses else 'FAIL: ' + ', '.join(misses)}")
    failed |= bool(misses)
if not sys.argv[1:]:
    print("no report given")
sys.exit(1 if failed or not sys.argv[1:] else 0)
