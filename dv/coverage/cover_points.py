# ============================================================================
# cover_points.py
# Hits of the top-level cover points over every run
# ============================================================================
"""Adds up the cover_points.json files that the top-level bench writes into
each run folder and reports every bin, and lists the cover properties of the
bound checkers from the merged coverage data. Exits 1 when a bin of the
corner-case point is unhit and not listed in unhit.csv, or when no run wrote
hits."""

import argparse
import csv
import json
import pathlib
import sys
from collections import defaultdict

HERE = pathlib.Path(__file__).resolve().parent
CORNER = "top.corner"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="coverage build folder with test/*/cover_points.json")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    files = sorted(pathlib.Path(args.build).glob("test/*/cover_points.json"))
    if not files:
        print("FAIL cover-points: no top-level run wrote cover_points.json")
        return 1
    hits = defaultdict(lambda: defaultdict(int))
    runs = defaultdict(lambda: defaultdict(list))
    for path in files:
        for point, bins in json.loads(path.read_text()).items():
            for name, count in bins.items():
                hits[point][name] += count
                if count:
                    runs[point][name].append(path.parent.name)

    with open(HERE / "unhit.csv", newline="") as handle:
        listed = {row["bin"]: row["reason"] for row in csv.DictReader(
            line for line in handle if line.strip() and not line.startswith("#"))}

    out = [f"Cover points of the top-level bench over {len(files)} runs", ""]
    failed = 0
    for point in sorted(hits):
        bins = hits[point]
        covered = sum(1 for count in bins.values() if count)
        out.append(f"{point}: {covered} of {len(bins)} bins hit")
        for name, count in sorted(bins.items()):
            where = ", ".join(sorted(set(runs[point][name]))[:3])
            if count:
                out.append(f"  hit   {count:>7}  {name}  ({where})")
            else:
                note = listed.get(name)
                out.append(f"  UNHIT {count:>7}  {name}" + (f"  (known: {note})" if note else ""))
                if point == CORNER and note is None:
                    failed = 1
        out.append("")
    checker = defaultdict(int)
    data = pathlib.Path(args.build) / "merged.dat"
    if data.exists():
        for text in data.read_text(encoding="latin-1").splitlines():
            if not text.startswith("C '"):
                continue
            body, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
            if fields.get("page", "").startswith("v_user/"):
                name = f"{pathlib.Path(fields['f']).stem}.{fields.get('o', '')}"
                checker[name] += int(count)
    covered = sum(1 for count in checker.values() if count)
    out.append(f"Cover properties of the bound checkers: {covered} of {len(checker)} hit")
    out.extend(f"  {'hit  ' if count else 'UNHIT'} {count:>9}  {name}" for name, count in sorted(checker.items()))
    pathlib.Path(args.report).write_text("\n".join(out) + "\n")
    corner = hits.get(CORNER, {})
    unhit = [name for name, count in corner.items() if not count]
    for name in unhit:
        state = "KNOWN" if name in listed else "FAIL"
        print(f"{state} cover-points: '{name}' not hit" + (f", {listed[name]}" if name in listed else ""))
    stale = [name for name in listed if corner.get(name)]
    for name in stale:
        print(f"FAIL cover-points: '{name}' is hit now, take it off unhit.csv")
        failed = 1
    if CORNER not in hits:
        print(f"FAIL cover-points: no run sampled {CORNER}")
        failed = 1
    if not failed:
        print(f"PASS cover-points: {len(corner) - len(unhit)} of {len(corner)} corner cases hit "
              f"(report {args.report})")
    return failed


if __name__ == "__main__":
    sys.exit(main())
