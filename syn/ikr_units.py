#!/usr/bin/env python3
"""Cells, registers and macros of a flat synthesized netlist by unit, and its largest register groups."""
import argparse
import collections
import re
import sys

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
REGISTER_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
MACRO_CELL = re.compile(r"^(fakeram|fakeregfile)")
BIT_SUFFIX = re.compile(r"(\[\d+\])+$")


def unit_of(name, depth):
    # Instance path down to the depth-th u_ instance, as in the timing report
    parts = re.split(r"[./]", name)[:-1]
    last = -1
    level = 0
    for index, part in enumerate(parts):
        if part.startswith("u_"):
            last = index
            level += 1
            if level == depth:
                break
    return "(top)" if last < 0 else ".".join(parts[:last + 1])


def register_group(name):
    # Register bit name without its cell suffix and bit index
    base = name.split("$", 1)[0]
    return BIT_SUFFIX.sub("", base)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--groups", type=int, default=30)
    parser.add_argument("--group-bits", type=int, default=1024,
                        help="list register groups of at least this many bits")
    parser.add_argument("--registers-only", action="store_true",
                        help="the netlist names only its registers by unit, so leave cells out")
    args = parser.parse_args()

    cells = collections.Counter()
    registers = collections.Counter()
    latches = collections.Counter()
    macros = collections.Counter()
    groups = collections.Counter()
    in_module = False
    modules = 0
    with open(args.netlist) as handle:
        for line in handle:
            if line.startswith("module "):
                in_module = True
                modules += 1
                continue
            if line.startswith("endmodule"):
                in_module = False
                continue
            if not in_module:
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) in ("input", "output", "inout", "wire", "assign"):
                continue
            cell, name = match.group(1), match.group(2).lstrip("\\")
            unit = unit_of(name, args.depth)
            cells[unit] += 1
            if REGISTER_CELL.match(cell):
                registers[unit] += 1
                groups[register_group(name)] += 1
            elif LATCH_CELL.match(cell):
                latches[unit] += 1
            elif MACRO_CELL.match(cell):
                macros[unit] += 1
    if modules != 1:
        sys.exit(f"ikr_units: expected one flat module, found {modules}")
    if not cells:
        sys.exit("ikr_units: no cell instance found")

    total_cells = sum(cells.values())
    total_registers = sum(registers.values())
    if args.registers_only:
        print(f"{'unit':<48} {'registers':>10} {'latches':>8} {'macros':>7}")
        for unit in sorted(registers, key=lambda name: -registers[name]):
            print(f"{unit:<48} {registers[unit]:>10} {latches[unit]:>8} {macros[unit]:>7}")
        print(f"{'total':<48} {total_registers:>10} {sum(latches.values()):>8} "
              f"{sum(macros.values()):>7}")
        print(f"cells in all {total_cells}")
    else:
        print(f"{'unit':<48} {'cells':>9} {'registers':>10} {'latches':>8} {'macros':>7}")
        for unit in sorted(cells, key=lambda name: -cells[name]):
            print(f"{unit:<48} {cells[unit]:>9} {registers[unit]:>10} {latches[unit]:>8} "
                  f"{macros[unit]:>7}")
        print(f"{'total':<48} {total_cells:>9} {total_registers:>10} {sum(latches.values()):>8} "
              f"{sum(macros.values()):>7}")
    print()
    print(f"Register groups of {args.group_bits} bits or more")
    print(f"{'bits':>7}  group")
    for group, bits in groups.most_common(args.groups):
        if bits < args.group_bits:
            break
        print(f"{bits:>7}  {group}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
