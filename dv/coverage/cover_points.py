# ============================================================================
# cover_points.py
# Hits of the top-level cover points over every run
# ============================================================================
"""Adds up the cover_points.json files that the top-level bench writes into
each run folder, of the coverage runs and of the simulator runs alike, and
reports every bin, and lists the cover properties of the
bound checkers from the merged coverage data. Exits 1 when a bin of any
top-level point is unhit and not listed in unhit.csv, when a listed bin is
hit or names no bin, or when no run wrote hits."""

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
    parser.add_argument("build", help="coverage build folder with merged.dat and test/*/cover_points.json")
    parser.add_argument("--runs", nargs="*", default=[],
                        help="further build folders with test/*/cover_points.json")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    files = sorted(path for folder in [args.build] + args.runs
                   for path in pathlib.Path(folder).glob("test/*/cover_points.json"))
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
        rows = list(csv.DictReader(
            line for line in handle if line.strip() and not line.startswith("#")))
    listed = {}
    for row in rows:
        if not row.get("point") or not row.get("bin") or not row.get("reason", "").strip():
            print(f"FAIL cover-points: unhit.csv row {row} needs a point, a bin and a reason")
            return 1
        listed[(row["point"], row["bin"])] = row["reason"]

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
                note = listed.get((point, name))
                out.append(f"  UNHIT {count:>7}  {name}" + (f"  (known: {note})" if note else ""))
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
    unhit = [(point, name) for point in sorted(hits) for name, count in sorted(hits[point].items())
             if not count]
    for point, name in unhit:
        reason = listed.get((point, name))
        state = "KNOWN" if reason else "FAIL"
        print(f"{state} cover-points: {point} '{name}' not hit" + (f", {reason}" if reason else ""))
        failed = 1 if reason is None else failed
    for point, name in listed:
        if name not in hits.get(point, {}):
            print(f"FAIL cover-points: unhit.csv names {point} '{name}', which is no bin")
            failed = 1
        elif hits[point][name]:
            print(f"FAIL cover-points: {point} '{name}' is hit now, take it off unhit.csv")
            failed = 1
    if CORNER not in hits:
        print(f"FAIL cover-points: no run sampled {CORNER}")
        failed = 1
    bins = sum(len(hits[point]) for point in hits)
    if not failed:
        print(f"PASS cover-points: {bins - len(unhit)} of {bins} bins hit, "
              f"{len(hits.get(CORNER, {}))} corner cases among them (report {args.report})")
    return failed


if __name__ == "__main__":
    sys.exit(main())
