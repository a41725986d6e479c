#!/usr/bin/env python3
"""Print the synthesis figures of one ORFS run from its reports folder."""

import re
import sys
from pathlib import Path

SUMMARY_LINE = re.compile(
    r"(clock|unit) (\S+) (?:unconstrained|slack (-?[\d.]+) depth (\d+) start (\S+) end (\S+))$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+(?:[eE][+-]?\d+)?)\s+cells$")
TYPE_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+(?:[eE][+-]?\d+)?)\s+(\S+)$")
AREA_LINE = re.compile(r"Chip area for (?:top )?module '\\?([^']+)': ([\d.]+)")


def fail(message):
    print(f"synth_report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"missing report {path}")
    return path.read_text()


def cell_figures(text):
    # the hierarchy section holds the totals of a hierarchical netlist
    marker = text.rfind("=== design hierarchy ===")
    section = text[marker:] if marker >= 0 else text[text.rfind("=== "):]
    cells = area = None
    macros = {}
    for line in section.splitlines():
        match = CELLS_LINE.match(line)
        if match and cells is None:
            cells = int(match.group(1))
            continue
        match = TYPE_LINE.match(line)
        if match and match.group(3).startswith(("fakeram", "fakeregfile")):
            macros[match.group(3)] = macros.get(match.group(3), 0) + int(match.group(1))
        match = AREA_LINE.search(line)
        if match:
            area = float(match.group(2))
    if cells is None or area is None:
        fail("no cell count or chip area in synth_stat.txt")
    return cells, area, macros


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_report.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    cells, area, macros = cell_figures(read(reports / "synth_stat.txt"))

    paths = []
    for line in read(reports / "synth_timing_summary.txt").splitlines():
        match = SUMMARY_LINE.match(line)
        if not match:
            fail(f"unparsed timing line: {line}")
        paths.append(match.groups())

    print(f"cells {cells}")
    print(f"area {area:.1f} um2")
    print(f"macros {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name} {count}")

    clocks = [path for path in paths if path[0] == "clock"]
    if not clocks:
        fail("no clock in the timing summary")
    for heading, kind in (("worst setup slack per clock, slow corner", "clock"),
                          ("worst setup slack per unit, slow corner", "unit")):
        print(heading)
        for _, name, slack, depth, start, end in (path for path in paths if path[0] == kind):
            if slack is None:
                print(f"  {name} unconstrained")
            else:
                print(f"  {name} {float(slack):.1f} ps, depth {depth}, {start} -> {end}")

    violated = [path for path in clocks if path[2] is not None and float(path[2]) < 0]
    print("setup " + ("violated" if violated else "met") + " at the slow corner")


if __name__ == "__main__":
    main()
