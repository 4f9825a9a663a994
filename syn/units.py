#!/usr/bin/env python3
# =============================================================================
# units.py : registers and cells of a flat netlist by sub-unit
# =============================================================================
"""Counts the cells of a flat gate-level netlist by the instance path that
synthesis keeps in register and macro names. A logic cell, whose name is
generated, is counted with the first register or macro that it feeds through
logic only, searching from the register inputs backwards in the order of the
sub-units' names. Logic that feeds only ports is counted as the top level."""

import argparse
import re
import sys
from collections import Counter, defaultdict, deque

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "rd_out", "rdata_out"}
INSTANCE = re.compile(r"^\s*([A-Za-z0-9_]+)\s+(\\\S+|[A-Za-z0-9_$]+)\s*\($")
PIN = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\),?$")


def unit_of(name, depth):
    """Sub-unit of a register or macro: its path without the last name,
    cut to `depth` levels, with generate blocks of the RAM wrappers dropped."""
    path = name.lstrip("\\").split("$")[0]
    parts = [p for p in re.split(r"\.(?![^\[]*\])", path)[:-1] if not p.startswith("g_macro")]
    keep = []
    for part in parts:
        keep.append(part)
        if not part.startswith("g_") and len(keep) >= depth:
            break
    return ".".join(keep) if keep else "(top)"


def parse(path):
    cells = []
    current = None
    with open(path) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire"):
                current = {"type": match.group(1), "name": match.group(2), "in": [], "out": []}
                cells.append(current)
                continue
            if current is None:
                continue
            match = PIN.match(line)
            if match:
                nets = [n.strip() for n in match.group(2).strip("{} ").split(",") if n.strip()]
                (current["out"] if match.group(1) in OUTPUT_PINS else current["in"]).extend(nets)
            elif line.strip().startswith(");"):
                current = None
    return cells


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--depth", type=int, default=1, help="levels of the instance path to keep")
    args = parser.parse_args()

    cells = parse(args.netlist)
    driver = {}
    for index, cell in enumerate(cells):
        for net in cell["out"]:
            driver[net] = index

    owner = {}
    registers = Counter()
    macros = Counter()
    starts = defaultdict(list)
    for index, cell in enumerate(cells):
        sequential = cell["type"].startswith("DFF") or cell["type"].startswith("fake")
        if sequential:
            unit = unit_of(cell["name"], args.depth)
            owner[index] = unit
            if cell["type"].startswith("DFF"):
                registers[unit] += 1
            else:
                macros[unit] += 1
            starts[unit].append(index)

    for unit in sorted(starts):
        queue = deque(starts[unit])
        while queue:
            index = queue.popleft()
            for net in cells[index]["in"]:
                source = driver.get(net)
                if source is not None and source not in owner:
                    owner[source] = unit
                    queue.append(source)

    counts = Counter(owner.get(index, "(top)") for index in range(len(cells)))
    width = max(len(u) for u in counts)
    print("%-*s %9s %9s %6s" % (width, "sub-unit", "cells", "registers", "macros"))
    for unit, count in sorted(counts.items(), key=lambda item: -item[1]):
        print("%-*s %9d %9d %6d" % (width, unit, count, registers[unit], macros[unit]))
    print("%-*s %9d %9d %6d" % (width, "total", len(cells), sum(registers.values()), sum(macros.values())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
