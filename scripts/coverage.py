#!/usr/bin/env python3
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
KNOWN_ISSUES = "doc/known_issues.rst"
EXCLUSIONS = "dv/coverage/exclusions.tsv"


def fields(key):
    return dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)


def points(path):
    with open(path, errors="replace") as handle:
        for text in handle:
            if text.startswith("C '"):
                key, count = text[3:].rstrip().rsplit("' ", 1)
                yield text, fields(key), int(count)


def first_column(title):
    names, previous, inside = set(), "", False
    with open(KNOWN_ISSUES) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text and re.fullmatch(r"[-=~^]+", text):
                inside = previous.strip() == title
            elif inside:
                match = re.match(r"\s*\* - ``([A-Za-z0-9_.:-]+)``", text)
                if match:
                    names.add(match.group(1))
            previous = text
    return names


def expected_data(build, seed):
    runs = {}
    for tb in sorted(glob.glob("dv/unit/*/tb.f")):
        unit = os.path.basename(os.path.dirname(tb))
        runs[f"unit-{unit}"] = f"{build}/unit/{unit}/cov-{seed}.dat"
    failing = first_column("Failing tests")
    with open("dv/tests/top_tests.txt") as handle:
        for text in handle:
            words = text.split()
            if len(words) < 2 or words[1] not in ("reduced", "both"):
                continue
            name = f"top-{words[0]}" + (":reduced" if words[1] == "both" else "")
            if name not in failing:
                runs[name] = f"{build}/top-reduced/{words[0]}-{seed}.dat"
    return runs


def read_exclusions():
    rules = []
    with open(EXCLUSIONS) as handle:
        for text in handle:
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            columns = text.rstrip("\n").split("\t")
            if len(columns) != 4 or not re.search(r"[a-z]", columns[3]):
                sys.exit(f"coverage: an exclusion needs four columns and a reason: {text.strip()}")
            rules.append((columns[0], re.compile(columns[1]), re.compile(columns[2])))
    return rules


def point_lines(point, sources):
    path = point["f"]
    if path not in sources:
        with open(path, errors="replace") as handle:
            sources[path] = handle.read().split("\n")
    numbers = [int(point["l"])]
    for span in filter(None, point.get("S", "").split(",")):
        first, _, last = span.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return [sources[path][number - 1] for number in numbers if 0 < number <= len(sources[path])]


def excluded(point, rules, sources):
    for pattern, kind, text in rules:
        if not fnmatch.fnmatch(point["f"], pattern) or not kind.search(point.get("o", "")):
            continue
        if text.pattern and not any(text.search(line) for line in point_lines(point, sources)):
            continue
        return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    build = os.path.realpath(sys.argv[1] if len(sys.argv) > 1 else "build")
    seed = os.environ.get("SEED", "1")
    out = f"{build}/coverage"
    os.makedirs(out, exist_ok=True)
    problems = []

    # data of every run that must have passed
    runs = expected_data(build, seed)
    print("Runs")
    for name, path in runs.items():
        present = os.path.isfile(path) and os.path.getsize(path) > 0
        print(f"  {'data' if present else 'MISSING'}  {name}")
        if not present:
            problems.append(f"no coverage data from {name}")
    found = {name: path for name, path in runs.items() if os.path.isfile(path) and os.path.getsize(path) > 0}
    if not found:
        print("coverage: failed (no coverage data)")
        return 1

    # merge, drop the exclusions and everything outside rtl/
    merged = f"{out}/merged.dat"
    subprocess.run(["verilator_coverage", "--write", merged, *found.values()], check=True)
    rules = read_exclusions()
    sources = {}
    with open(f"{out}/design.dat", "w") as design, open(f"{out}/excluded.txt", "w") as dropped:
        with open(merged, errors="replace") as handle:
            for text in handle:
                if not text.startswith("C '"):
                    design.write(text)
        for text, point, count in points(merged):
            if point.get("page", "").startswith("v_user") or not point.get("f", "").startswith("rtl/"):
                continue
            if excluded(point, rules, sources):
                dropped.write(f"{point['f']}:{point['l']} {point.get('o', '')} {count}\n")
            else:
                design.write(text)
    subprocess.run(["verilator_coverage", "--write-info", f"{out}/design.info", f"{out}/design.dat"], check=True)

    # lines and branches per unit folder of rtl/
    lines, branches = defaultdict(dict), defaultdict(dict)
    with open(f"{out}/design.info") as handle:
        for text in handle:
            kind, _, value = text.strip().partition(":")
            if kind == "SF":
                path = value
                unit = path.split("/")[1]
            elif kind == "DA":
                number, count = value.split(",")[:2]
                key = (path, number)
                lines[unit][key] = lines[unit].get(key, False) or int(count) > 0
            elif kind == "BRDA":
                number, block, branch, count = value.split(",")
                key = (path, number, block, branch)
                branches[unit][key] = branches[unit].get(key, False) or (count != "-" and int(count) > 0)
    if not lines:
        problems.append("no line data")
    print(f"\n  {'unit':10} {'lines':>7} {'of':>7} {'':>7} {'branch':>7} {'of':>7}")
    rows = []
    for unit in sorted(set(lines) | set(branches)):
        rows.append((unit, [sum(lines[unit].values()), len(lines[unit]),
                            sum(branches[unit].values()), len(branches[unit])]))
    rows.append(("total", [sum(column) for column in zip(*(figures for _, figures in rows))] or [0, 0, 0, 0]))
    for name, (lh, la, bh, ba) in rows:
        low = percent(lh, la) < TARGET or percent(bh, ba) < TARGET
        print(f"  {name:10} {lh:7} {la:7} {percent(lh, la):6.1f}% {bh:7} {ba:7} {percent(bh, ba):6.1f}%"
              + (f"  below {TARGET:.0f}%" if low else ""))
        if low:
            problems.append(f"{name} below {TARGET:.0f}%")

    # cover points, with the runs that hit each
    hits = defaultdict(list)
    for name, path in found.items():
        for _, point, count in points(path):
            if point.get("page", "").startswith("v_user"):
                module = re.sub(r"__[A-Za-z0-9_]+$", "", point["page"].removeprefix("v_user/"))
                hits[f"{module}.{point['o']}"] += [name] if count > 0 else []
    listed = first_column("Missed cover points")
    print("\nCover points")
    if not hits:
        problems.append("no cover point was compiled")
    for point in sorted(hits):
        runners = sorted(set(hits[point]))
        if runners and point in listed:
            verdict = "HIT, but listed as missed"
            problems.append(f"{point} is hit but listed in {KNOWN_ISSUES}")
        elif runners:
            verdict = "HIT"
        elif point in listed:
            verdict = "MISS, listed"
        else:
            verdict = "MISS"
            problems.append(f"{point} missed")
        print(f"  {verdict:26} {point:46} {' '.join(runners) or '-'}")

    if problems:
        print(f"coverage: failed ({'; '.join(problems)})")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
