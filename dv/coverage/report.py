# ============================================================================
# report.py
# Line and branch coverage of the RTL per unit
# ============================================================================
"""Reads the merged coverage of every run, drops the exclusions of
exclusions.csv, and writes a table per unit and the uncovered lines and
branches of each unit. Lines come from the lcov file that verilator_coverage
writes. Branches come from its data file, where one source branch has a
point per instance of its module, so the points of one file, line, column
and kind are merged and the branch counts as taken when any instance took
it. Exits 1 when the total line or branch coverage is below the target, or
when an exclusion no longer matches any line."""

import argparse
import csv
import fnmatch
import pathlib
import re
import sys
from collections import defaultdict

ROOT = pathlib.Path(__file__).resolve().parents[2]
EXCLUSIONS = pathlib.Path(__file__).resolve().parent / "exclusions.csv"
UNITS = ["ingress", "order", "alloc", "lcache", "axim", "level", "root", "evq", "sweep",
         "csr", "ram", "first_set", "reset_sync", "top", "pkg"]

# Verilator names each point after its statement. A "block" point marks the
# body of a process or function and is counted as a line, not a branch.
NOT_BRANCH = {"block"}


def unit_of(path):
    name = path.name.removeprefix("utm_").removesuffix(".sv")
    for unit in sorted(UNITS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return name


def relative(path):
    source = pathlib.Path(path).resolve()
    try:
        return str(source.relative_to(ROOT))
    except ValueError:
        return str(source)


def read_info(path):
    """{file: {line: count}} from an lcov file."""
    files = {}
    current = None
    for text in pathlib.Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = files.setdefault(relative(text[3:]), {})
        elif text.startswith("DA:") and current is not None:
            line, count = text[3:].split(",")[:2]
            current[int(line)] = current.get(int(line), 0) + int(count)
        elif text == "end_of_record":
            current = None
    return files


def read_branches(path):
    """{file: {(line, column, kind): count}} of the branch points of a
    verilator_coverage data file, merged over instances."""
    files = {}
    for text in pathlib.Path(path).read_text(encoding="latin-1").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        if not fields.get("page", "").startswith("v_branch/") or fields.get("o") in NOT_BRANCH:
            continue
        points = files.setdefault(relative(fields["f"]), {})
        key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        points[key] = points.get(key, 0) + int(count)
    return files


def read_exclusions():
    with open(EXCLUSIONS, newline="") as handle:
        rows = [row for row in csv.DictReader(
            line for line in handle if line.strip() and not line.startswith("#"))]
    for row in rows:
        if not row.get("reason", "").strip():
            sys.exit(f"FAIL coverage: exclusion {row} has no reason")
    return rows


def excluded(rows, file, text, used):
    for index, row in enumerate(rows):
        if not fnmatch.fnmatch(file, row["file"]):
            continue
        if row["line"] == "*" or row["line"] == text.strip():
            used.add(index)
            return True
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("info", help="merged lcov info file")
    parser.add_argument("data", help="merged verilator_coverage data file")
    parser.add_argument("--report", required=True, help="report file to write")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    args = parser.parse_args()

    rows = read_exclusions()
    used = set()
    totals = defaultdict(lambda: [0, 0, 0, 0])
    holes = defaultdict(list)
    line_files = read_info(args.info)
    branch_files = read_branches(args.data)
    for file in sorted(set(line_files) | set(branch_files)):
        if not file.startswith("rtl/"):
            continue
        lines = line_files.get(file, {})
        branches = sorted((line, kind, taken)
                          for (line, _column, kind), taken in branch_files.get(file, {}).items())
        source = (ROOT / file).read_text().splitlines()
        unit = unit_of(pathlib.Path(file))
        entry = totals[unit]
        for number, count in sorted(lines.items()):
            text = source[number - 1] if number <= len(source) else ""
            if excluded(rows, file, text, used):
                continue
            entry[0] += 1
            entry[1] += count > 0
            if count == 0:
                holes[unit].append(f"{file}:{number}: line  {text.strip()}")
        for number, kind, taken in branches:
            text = source[number - 1] if number <= len(source) else ""
            if excluded(rows, file, text, used):
                continue
            entry[2] += 1
            entry[3] += taken > 0
            if taken == 0:
                holes[unit].append(f"{file}:{number}: {kind:<5} {text.strip()}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = ["Line and branch coverage of rtl/ (bound checkers excluded, see exclusions.csv)", "",
           f"{'Unit':<11} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}"]
    grand = [0, 0, 0, 0]
    for unit in sorted(totals, key=lambda name: UNITS.index(name) if name in UNITS else 99):
        lines, lines_hit, branches, branches_hit = totals[unit]
        if not lines and not branches:
            continue
        grand = [a + b for a, b in zip(grand, totals[unit])]
        out.append(f"{unit:<11} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):6.1f} "
                   f"{branches_hit:>6}/{branches:<6} {percent(branches_hit, branches):6.1f}")
    line_total = percent(grand[1], grand[0])
    branch_total = percent(grand[3], grand[2])
    out.append(f"{'total':<11} {grand[1]:>6}/{grand[0]:<6} {line_total:6.1f} "
               f"{grand[3]:>6}/{grand[2]:<6} {branch_total:6.1f}")
    out.append("")
    for unit in sorted(holes):
        out.append(f"Uncovered in {unit} ({len(holes[unit])})")
        out.extend("  " + hole for hole in holes[unit])
        out.append("")
    report = pathlib.Path(args.report)
    report.write_text("\n".join(out) + "\n")
    print("\n".join(out[:out.index("")  + 1 + len(totals) + 2]).rstrip())

    failed = 0
    for index, row in enumerate(rows):
        if index not in used:
            print(f"FAIL coverage: exclusion matches nothing: {row['file']} '{row['line']}'")
            failed = 1
    if line_total < args.target or branch_total < args.target:
        print(f"FAIL coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
              f"target {args.target:.0f}% (uncovered lines in {report})")
        return 1
    if not failed:
        print(f"PASS coverage: lines {line_total:.1f}%, branches {branch_total:.1f}% (report {report})")
    return failed


if __name__ == "__main__":
    sys.exit(main())
