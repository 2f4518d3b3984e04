#!/usr/bin/env python3
"""Prints the layout results table of syn/README.rst from the units' signoff.rpt files."""
import os
import re
import subprocess
import sys


def read_report(path):
    figures = {}
    for line in open(path).read().splitlines():
        key, _, value = line.rpartition(" ")
        figures[key] = float(value)
    return figures


def slack(value):
    return f"{value:+,.1f}"


def units_in_order():
    text = open(os.path.join(os.path.dirname(__file__), "units.mk")).read()
    match = re.search(r"^IKR_UNITS\s*=\s*((?:.*\\\n)*.*)$", text, re.M)
    return match.group(1).replace("\\\n", " ").split()


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: ikr_pnr_table.py BUILD/pnr")
    folder = sys.argv[1]
    columns = ["Make target", "Cells (macros)", "WC setup, hold", "BC setup, hold",
               "Slew, capacitance, fan-out violations", "Router", "Equivalence", "Wall time",
               "Sign-off"]
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    print("   * - " + "\n     - ".join(columns))
    missing = []
    for unit in units_in_order():
        path = os.path.join(folder, unit, "signoff.rpt")
        if not os.path.exists(path):
            missing.append(unit)
            continue
        figures = read_report(path)
        gate = subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__),
                                                            "ikr_pnr_check.py"), path],
                              capture_output=True, text=True)
        cells = f"{int(figures['cells']):,}"
        if figures.get("macros", 0):
            cells += f" ({int(figures['macros'])})"
        if "equivalence_exit" not in figures:
            row = [f"``make pnr-{unit.removeprefix('ikr_')}``", cells, "", "", "", "not finished",
                   "", "", "fails"]
            print("   * - " + "\n     - ".join(row).replace(" \n", "\n").rstrip())
            continue
        design_rules = sum(figures[f"{kind}_violations {corner}"]
                           for kind in ("slew", "capacitance", "fanout")
                           for corner in ("WC", "BC"))
        router = "clean" if figures["unrouted_nets"] == 0 and figures["route_violations"] == 0 \
            else f"{int(figures['unrouted_nets'])} unrouted, {int(figures['route_violations'])} violations"
        row = [f"``make pnr-{unit.removeprefix('ikr_')}``", cells,
               f"{slack(figures['slack WC setup'])}, {slack(figures['slack WC hold'])}",
               f"{slack(figures['slack BC setup'])}, {slack(figures['slack BC hold'])}",
               f"{int(design_rules)}", router,
               "equivalent" if figures["equivalence_exit"] == 0 else "not proved",
               f"{round(figures['wall_s'] / 60)} min",
               "passes" if gate.returncode == 0 else "fails"]
        print("   * - " + "\n     - ".join(row))
    if missing:
        sys.exit("no report of " + " ".join(missing))


main()
