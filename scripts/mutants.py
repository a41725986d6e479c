#!/usr/bin/env python3
"""Planted one-line RTL faults (deliberate test bugs), drawn once and run on copies.

draw N [--exclude GLOB]... UNIT=TEST...
                    : add N rows, half in control logic, drawn with shuf from the units' RTL,
                      leaving out the files that match a GLOB
run DIR [ID...]     : apply every active row, or the rows named, to a copy of the tree,
                      rebuild the unit it touches and run the unit test of the row
"""

import fnmatch
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
KNOWN_ISSUES = "doc/known_issues.rst"
MAX_WAIVED = 2
# A time-out is no kill, only the testbench's cycle watchdog is. The limit is
# CPU time, far above the slowest watchdog stop seen (1,077 s of wall-clock time
# on a loaded machine), because beside the other jobs of a CI run on two cores
# a test can take several times its CPU time. Three times as much wall-clock
# time is a backstop.
TEST_TIMEOUT = 1800
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "active", "waiver"]
SEED_NAME = b"hornblende-bf mutant draw"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

SKIPPED_STARTS = ("import", "module", "input", "output", "parameter", "localparam", "logic", "typedef", "wire", "for (genvar")

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|credit|pointer|ptr|full|empty|start|done|busy|pending|"
    r"enable|take|commit|admit|lost|mark|release|grant|request|last|first|skip|swap|rst_n|"
    r"\bif \(|\bcase\b"
)


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as handle:
        for text in handle:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match is not None:
            return text[: match.start()] + replacement + text[match.end() :]
    return None


def candidates(unit, excluded):
    lines = []
    for name in sorted(os.listdir(f"rtl/{unit}")):
        if not name.endswith(".sv") or "_chk" in name or "_bind" in name:
            continue
        path = f"rtl/{unit}/{name}"
        if any(fnmatch.fnmatch(path, pattern) for pattern in excluded):
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0].strip()
                if not code or code.startswith(SKIPPED_STARTS):
                    continue
                if mutate(text.rstrip("\n")) is not None:
                    lines.append((path, number, text.rstrip("\n")))
    return lines


def random_source(path):
    stream = b""
    block = 0
    while len(stream) < 1 << 16:
        stream += hashlib.sha256(SEED_NAME + block.to_bytes(4, "big")).digest()
        block += 1
    with open(path, "wb") as handle:
        handle.write(stream)


def shuf(items, count):
    source = "build/mutant_random_source"
    os.makedirs("build", exist_ok=True)
    random_source(source)
    listing = "\n".join(f"{index}" for index in range(len(items))) + "\n"
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=listing, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [items[int(index)] for index in picked]


def draw(count, tests, excluded):
    rows = read_table()
    next_id = 1 + max([int(row["id"][1:]) for row in rows], default=0)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [(unit, *c) for unit in tests for c in candidates(unit, excluded) if (c[0], str(c[1])) not in taken]
    control = [c for c in pool if CONTROL_WORDS.search(c[3])]
    data = [c for c in pool if not CONTROL_WORDS.search(c[3])]
    for kind, group, share in (("control", control, count - count // 2), ("data", data, count // 2)):
        for unit, path, number, text in sorted(shuf(group, share), key=lambda c: (c[1], c[2])):
            rows.append({
                "id": f"m{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                "line": str(number), "old": text.strip(), "new": mutate(text).strip(),
                "test": tests[unit], "active": "yes", "waiver": "-",
            })
            next_id += 1
    write_table(rows)


def cpu_limit():
    resource.setrlimit(resource.RLIMIT_CPU, (TEST_TIMEOUT, TEST_TIMEOUT + 60))


def copy_tree(files, copy):
    shutil.rmtree(copy, ignore_errors=True)
    for name in files:
        target = os.path.join(copy, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)


def run_row(row, workdir, files, copy_build):
    began = time.monotonic()
    copy = os.path.join(workdir, row["id"])
    copy_tree(files, copy)
    path = os.path.join(copy, row["file"])
    lines = []
    if os.path.exists(path):
        with open(path) as handle:
            lines = handle.readlines()
    # a line moved by edits above it is found again by its text, nearest first
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            shutil.rmtree(copy, ignore_errors=True)
            return row["id"], "gone"
        index = min(found, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    # rebuild the touched unit alone, then run its test
    target, *arguments = row["test"].split()
    unit = target.removeprefix("unit-")
    binary = os.path.join(copy_build, "unit", unit, "hbf_tb_unit")
    command = ["make", "--no-print-directory", f"BUILD={copy_build}", "JOBS=2"]
    built = subprocess.run(command + [binary], cwd=copy, capture_output=True, text=True)
    output = built.stdout + built.stderr
    outcome = "build-error"
    if built.returncode == 0:
        try:
            result = subprocess.run(command + [target] + arguments, cwd=copy, capture_output=True,
                                    text=True, timeout=3 * TEST_TIMEOUT, preexec_fn=cpu_limit)
            output += result.stdout + result.stderr
            outcome = "killed" if result.returncode != 0 else "survived"
            if re.search(r"^test stopped by signal (9|24)$", output, re.MULTILINE):
                outcome = "timed-out"
        except subprocess.TimeoutExpired:
            output += f"test timed out after {3 * TEST_TIMEOUT} s\n"
            outcome = "timed-out"
    with open(os.path.join(workdir, row["id"] + ".log"), "w") as handle:
        handle.write(output)
    shutil.rmtree(copy, ignore_errors=True)
    seconds[row["id"]] = round(time.monotonic() - began)
    return row["id"], outcome


seconds = {}


def listed(title, prefix):
    """First-column names of the list table under one heading of the known issues."""
    names = set()
    if not os.path.exists(KNOWN_ISSUES):
        return names
    previous = ""
    inside = False
    with open(KNOWN_ISSUES) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text and re.fullmatch(r"[-=~^]+", text):
                inside = previous.strip() == title
            elif inside:
                match = re.match(r"\s*\* - ``(" + prefix + r"[A-Za-z0-9_-]+)``", text)
                if match:
                    names.add(match.group(1))
            previous = text
    return names


def run(workdir, only):
    os.makedirs(workdir, exist_ok=True)
    if not os.path.exists(TABLE):
        print(f"{TABLE} is missing")
        print("mutants: 0 killed, 1 failed")
        return False
    table = read_table()
    rows = [row for row in table if row["active"] == "yes" and (not only or row["id"] in only)]
    if not rows:
        print(f"{TABLE} has no active row to run")
        print("mutants: 0 killed, 1 failed")
        return False
    surviving = {name.removeprefix("mutant-") for name in listed("Surviving planted faults", "mutant-")}
    failing_tests = listed("Failing tests", "")
    waived = [row["id"] for row in table if row["active"] == "yes" and row["waiver"] != "-"]

    # A row whose test fails without the fault cannot show a kill, and only
    # unit tests rebuild the unit alone. A test with its own arguments (a
    # seed) is not part of the test run, so it is run here without the fault.
    runnable = [row for row in rows if row["test"].startswith("unit-")
                and row["test"].split()[0] not in failing_tests]
    listing = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], capture_output=True,
                             text=True, check=True).stdout.split("\n")
    files = [name for name in listing if name and os.path.isfile(name)]

    # A copy builds in a folder of the same relative name as the build folder
    # that holds the copies, so that ccache finds the objects of the unit
    # builds there. The unchanged copy of the baseline runs builds the same way.
    copy_build = os.path.relpath(os.path.dirname(os.path.abspath(workdir)))
    if copy_build.startswith("..") or copy_build == ".":
        copy_build = "build"
    baseline = {}
    copy = os.path.join(workdir, "baseline")
    for test in sorted({row["test"] for row in runnable if " " in row["test"]}):
        if not os.path.isdir(copy):
            copy_tree(files, copy)
        target, *arguments = test.split()
        result = subprocess.run(["make", "--no-print-directory", f"BUILD={copy_build}", "JOBS=2", target]
                                + arguments, cwd=copy, capture_output=True, text=True)
        baseline[test] = result.returncode == 0
        print(f"{test} without a fault: {'passed' if baseline[test] else 'failed'}")
    if all(baseline.values()):
        shutil.rmtree(copy, ignore_errors=True)
    failing_baseline = {test for test, good in baseline.items() if not good}
    runnable = [row for row in runnable if row["test"] not in failing_baseline]
    with ThreadPoolExecutor(max_workers=int(os.environ.get("PARALLEL", "4"))) as pool:
        outcomes = dict(pool.map(lambda row: run_row(row, workdir, files, copy_build), runnable))

    killed = failed = 0
    for row in rows:
        outcome = outcomes.get(row["id"])
        if row["test"] in failing_baseline:
            outcome = "not judged: its test fails without the fault"
            failed += 1
        elif row["test"].split()[0] in failing_tests and row["id"] in surviving:
            outcome = "not judged while its test fails, listed in doc/known_issues.rst"
        elif row["test"].split()[0] in failing_tests:
            outcome = "not judged: its test is in the failing-tests table"
            failed += 1
        elif outcome is None:
            outcome = "not run: the table names no unit test"
            failed += 1
        elif outcome == "killed" and row["id"] in surviving:
            outcome = "killed, but listed as surviving in doc/known_issues.rst"
            failed += 1
        elif outcome == "killed":
            killed += 1
        elif outcome == "survived" and row["waiver"] != "-":
            outcome = "survived, waived: " + row["waiver"]
        elif outcome == "survived" and row["id"] in surviving:
            outcome = "survived, listed in doc/known_issues.rst"
        elif outcome == "timed-out":
            outcome = "timed out (see its log), which is no kill"
            failed += 1
        elif outcome == "build-error":
            outcome = "does not build; set the row inactive"
            failed += 1
        elif outcome == "gone":
            outcome = "gone: its line is no longer in the file; set the row inactive"
            failed += 1
        else:
            failed += 1
        took = f"{seconds[row['id']]:5d} s" if row["id"] in seconds else "      "
        print(f"{row['id']} {row['unit']:8} {row['test']:16} {took} {outcome}")
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows are waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
        failed += 1
    print(f"mutants: {killed} killed, {failed} failed")
    return failed == 0


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        workdir = sys.argv[2] if len(sys.argv) > 2 else "build/mutants"
        sys.exit(0 if run(workdir, set(sys.argv[3:])) else 1)
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        arguments = sys.argv[3:]
        excluded = []
        while len(arguments) >= 2 and arguments[0] == "--exclude":
            excluded.append(arguments[1])
            arguments = arguments[2:]
        tests = dict(item.split("=") for item in arguments)
        draw(int(sys.argv[2]), tests, excluded)
        return
    print(__doc__)
    sys.exit(2)


if __name__ == "__main__":
    main()
