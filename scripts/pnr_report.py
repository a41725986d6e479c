#!/usr/bin/env python3
"""Print the layout figures of one ORFS run and fail unless it is clean."""

import re
import sys
from pathlib import Path

COUNT_LINE = re.compile(r"^(cells|macros|unrouted) (\d+)$")
AREA_LINE = re.compile(r"^(area|core_area) ([\d.]+)$")
SLACK_LINE = re.compile(r"^(setup|hold) (\S+) slack (-?[\d.]+) start (\S+) end (\S+)$")
LATENCY_LINE = re.compile(r"^latency (\S+) min (-?[\d.]+) max (-?[\d.]+)$")
VIOLATIONS_LINE = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$")
HOLD_ENDPOINTS_LINE = re.compile(r"^\[INFO RSZ-0046\] Found (\d+) endpoints with hold violations\.$")
HOLD_BUFFERS_LINE = re.compile(r"^\[INFO RSZ-0032\] Inserted (\d+) hold buffers\.$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.")
CORNERS = ("WC", "BC")
LAYOUT_LOGS = ("2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route",
               "6_report")


def fail(message):
    print(f"pnr_report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"missing report {path}")
    return path.read_text()


def summary_figures(text):
    figures = {}
    slacks = {}
    latencies = {}
    for line in text.splitlines():
        match = COUNT_LINE.match(line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        match = AREA_LINE.match(line)
        if match:
            figures[match.group(1)] = float(match.group(2))
            continue
        match = SLACK_LINE.match(line)
        if match:
            slacks[(match.group(1), match.group(2))] = (float(match.group(3)), match.group(4),
                                                         match.group(5))
            continue
        match = LATENCY_LINE.match(line)
        if match:
            latencies[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        fail(f"unparsed summary line: {line}")
    for name in ("cells", "macros", "unrouted", "area", "core_area"):
        if name not in figures:
            fail(f"no {name} in pnr_summary.txt")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                fail(f"no {check} slack at the {corner} corner in pnr_summary.txt")
    for corner in CORNERS:
        if corner not in latencies:
            fail(f"no clock latency at the {corner} corner in pnr_summary.txt")
    return figures, slacks, latencies


def route_violations(text):
    # the detailed router reports the count after every iteration; the last
    # one is what the layout keeps
    counts = [int(match.group(1)) for match in map(VIOLATIONS_LINE.match, text.splitlines())
              if match]
    if not counts:
        fail("no violation count in 5_2_route.log")
    return counts[-1]


def hold_repair(text):
    # endpoints found and buffers inserted by the hold repair of one step
    endpoints = sum(int(match.group(1)) for match in
                    map(HOLD_ENDPOINTS_LINE.match, text.splitlines()) if match)
    buffers = sum(int(match.group(1)) for match in
                  map(HOLD_BUFFERS_LINE.match, text.splitlines()) if match)
    return endpoints, buffers


def elapsed_seconds(text, name):
    for line in text.splitlines():
        match = ELAPSED_LINE.match(line)
        if match:
            hours, minutes, seconds = match.groups()
            return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    fail(f"no elapsed time in {name}")
    return 0.0


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py WORK_HOME DESIGN_NICKNAME")
    work = Path(sys.argv[1])
    nickname = sys.argv[2]
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"

    figures, slacks, latencies = summary_figures(read(reports / "pnr_summary.txt"))
    violations = route_violations(read(logs / "5_2_route.log"))

    # run time of the layout steps, synthesis left out
    layout_logs = sorted(path for path in logs.glob("[2-6]_*.log")
                         if not path.name.startswith("6_pnr_timing"))
    for stem in LAYOUT_LOGS:
        if not (logs / f"{stem}.log").is_file():
            fail(f"missing log {logs / stem}.log")
    runtime = sum(elapsed_seconds(read(path), path.name) for path in layout_logs)

    utilization = 100.0 * figures["area"] / figures["core_area"]
    print(f"unit {nickname}")
    print(f"cells {figures['cells']}, macros {figures['macros']}")
    print(f"cell area {figures['area']:.1f} um2, core {figures['core_area']:.1f} um2, "
          f"utilization {utilization:.1f}%")
    print(f"unrouted nets {figures['unrouted']}")
    print(f"router DRC violations {violations}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack, start, end = slacks[(check, corner)]
            print(f"worst {check} slack {corner} {slack:.1f} ps, {start} -> {end}")
    for corner in CORNERS:
        early, late = latencies[corner]
        print(f"clock latency {corner} {early:.1f} to {late:.1f} ps")
    for stem, step in (("4_1_cts", "clock tree synthesis"), ("5_1_grt", "global routing")):
        endpoints, buffers = hold_repair(read(logs / f"{stem}.log"))
        print(f"hold repair in {step}: {endpoints} endpoints, {buffers} buffers")
    print(f"layout run time {runtime / 60:.1f} min")

    problems = []
    if figures["unrouted"]:
        problems.append(f"{figures['unrouted']} unrouted nets")
    if violations:
        problems.append(f"{violations} router DRC violations")
    for (check, corner), (slack, _, _) in sorted(slacks.items()):
        if slack < 0:
            problems.append(f"negative {check} slack at {corner}")
    if problems:
        print("layout failed: " + ", ".join(problems))
        sys.exit(1)
    print("layout clean")


if __name__ == "__main__":
    main()
