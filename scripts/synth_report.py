#!/usr/bin/env python3
"""Print the synthesis figures of one ORFS run, or a table of several units."""

import re
import sys
from pathlib import Path

SUMMARY_LINE = re.compile(
    r"(clock|unit|reset) (\S+) "
    r"(?:unconstrained|slack (-?[\d.]+) depth (\d+) start (\S+) end (\S+))$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+(?:[eE][+-]?\d+)?)\s+cells$")
TYPE_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+(?:[eE][+-]?\d+)?)\s+(\S+)$")
AREA_LINE = re.compile(r"Chip area for (?:top )?module '\\?([^']+)': ([\d.]+)")
ELAPSED_LINE = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")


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


def unit_figures(reports):
    cells, area, macros = cell_figures(read(reports / "synth_stat.txt"))
    paths = []
    for line in read(reports / "synth_timing_summary.txt").splitlines():
        match = SUMMARY_LINE.match(line)
        if not match:
            fail(f"unparsed timing line: {line}")
        paths.append(match.groups())
    if not any(path[0] == "clock" for path in paths):
        fail(f"no clock in the timing summary of {reports}")
    if any(path[0] == "clock" and path[2] is not None for path in paths) and \
            not any(path[0] == "unit" for path in paths):
        fail(f"no unit paths in the timing summary of {reports}")
    return cells, area, macros, paths


def worst_clock_path(paths):
    timed = [path for path in paths if path[0] == "clock" and path[2] is not None]
    if not timed:
        return None
    return min(timed, key=lambda path: float(path[2]))


def print_unit(reports):
    cells, area, macros, paths = unit_figures(reports)
    print(f"cells {cells}")
    print(f"area {area:.1f} um2")
    print(f"macros {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name} {count}")

    for heading, kind in (("worst setup slack per clock, slow corner", "clock"),
                          ("worst setup slack from each reset, slow corner", "reset"),
                          ("worst setup slack per unit, slow corner", "unit")):
        print(heading)
        for _, name, slack, depth, start, end in (path for path in paths if path[0] == kind):
            if slack is None:
                print(f"  {name} " + ("no timed path" if kind == "reset" else "unconstrained"))
            else:
                print(f"  {name} {float(slack):.1f} ps, depth {depth}, {start} -> {end}")

    worst = worst_clock_path(paths)
    if worst is None:
        print("no timed path at the slow corner")
        return False
    violated = float(worst[2]) < 0
    print("setup " + ("violated" if violated else "met") + " at the slow corner")
    return not violated


def run_cost(logs):
    # run time summed over the synthesis steps, and the largest peak of any
    seconds = 0.0
    peak = 0
    steps = sorted(logs.glob("1_*.log"))
    if not steps:
        fail(f"no synthesis logs in {logs}")
    for path in steps:
        for line in read(path).splitlines():
            match = ELAPSED_LINE.match(line)
            if match:
                hours, minutes, secs, kilobytes = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(kilobytes))
    if peak == 0:
        fail(f"no elapsed time in the logs of {logs}")
    return seconds, peak


def print_table(root, units):
    # every unit must have finished; a missing report fails in read()
    rows = []
    for unit in units:
        cells, area, macros, paths = unit_figures(root / "reports" / "asap7" / unit / "base")
        seconds, peak = run_cost(root / "logs" / "asap7" / unit / "base")
        rows.append((unit, cells, area, sum(macros.values()), worst_clock_path(paths), seconds,
                     peak))

    print(f"{'unit':<16} {'cells':>9} {'area um2':>10} {'macros':>6} {'slack ps':>9} "
          f"{'min':>6} {'GB':>5}  worst path")
    met = True
    for unit, cells, area, macro_count, worst, seconds, peak in rows:
        cost = f"{seconds / 60:>6.1f} {peak / 1048576:>5.1f}"
        if worst is None:
            print(f"{unit:<16} {cells:>9} {area:>10.1f} {macro_count:>6} {'none':>9} {cost}  "
                  "no timed path")
            met = False
            continue
        _, _, slack, depth, start, end = worst
        met = met and float(slack) >= 0
        print(f"{unit:<16} {cells:>9} {area:>10.1f} {macro_count:>6} {float(slack):>9.1f} {cost}  "
              f"{start} -> {end} ({depth} cells)")
    total_cells = sum(row[1] for row in rows)
    total_area = sum(row[2] for row in rows)
    print(f"{'sum':<16} {total_cells:>9} {total_area:>10.1f} {sum(row[3] for row in rows):>6}")
    print("setup met at the slow corner in every unit" if met else
          "setup violated or not timed at the slow corner")
    return met


def main():
    if len(sys.argv) == 2:
        met = print_unit(Path(sys.argv[1]))
    elif len(sys.argv) > 3 and sys.argv[1] == "--units":
        met = print_table(Path(sys.argv[2]), sys.argv[3:])
    else:
        fail("usage: synth_report.py REPORTS_DIR | --units WORK_HOME UNIT...")
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
