# ============================================================================
# times.py
# Wall times of the CI checks and their targets
# ============================================================================
"""Reads the log that timed_shell writes, one line per recipe line
(BUILD:TARGET START END STATUS), and writes the span and the busy time of
each check and the wall time of every target. The busy time of a check is
the sum of the wall times of its targets that run no make of their own, so
a Verilator model, whose C++ is compiled by a make that takes several job
slots, counts as one slot. Exits 1 when a check has no target in the log."""

import argparse
import pathlib
import sys
from collections import defaultdict

CHECK_OF_PREFIX = [("lint", "lint"), ("elab", "elab"), ("formal", "formal"), ("test-", "test"),
                   ("compile-", "test"), ("mutant", "mutants"), ("coverage", "coverage")]

# Targets whose recipe runs another make
PARENTS = ("ci", "ci-checks", "coverage", "coverage-lines", "test", "mutants")
COVERAGE_PARENTS = ("coverage-long", "coverage-short")


def is_parent(build, target, top_build):
    if target in COVERAGE_PARENTS:
        return True
    return build == top_build and (target in PARENTS or target.startswith("mutant-"))


def check_of(build, target, top_build):
    if build != top_build:
        if "coverage" in build:
            return "coverage"
        if "mutants" in build:
            return "mutants"
        return None
    for prefix, check in CHECK_OF_PREFIX:
        if target.startswith(prefix):
            return check
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="log of timed_shell")
    parser.add_argument("--build", default="build", help="build folder of the CI make")
    parser.add_argument("--checks", required=True, help="checks of the CI, in order")
    parser.add_argument("--targets", required=True, help="file to write the target times to")
    args = parser.parse_args()

    checks = args.checks.split()
    targets = {}
    path = pathlib.Path(args.log)
    lines = path.read_text().splitlines() if path.exists() else []
    for number, text in enumerate(lines, 1):
        fields = text.split()
        if len(fields) != 4 or ":" not in fields[0]:
            print(f"FAIL ci-times: {path}:{number} is not LABEL START END STATUS")
            return 1
        build, target = fields[0].rsplit(":", 1)
        start, end, status = float(fields[1]), float(fields[2]), int(fields[3])
        entry = targets.setdefault((build, target), [start, end, 0.0, 0])
        entry[0] = min(entry[0], start)
        entry[1] = max(entry[1], end)
        entry[2] += end - start
        entry[3] = entry[3] or status
    if not targets:
        print(f"FAIL ci-times: no target in {path}")
        return 1

    origin = min(entry[0] for entry in targets.values())
    finish = max(entry[1] for entry in targets.values())
    spans = defaultdict(lambda: [None, None, 0.0, 0, 0])
    rows = []
    for (build, target), (start, end, wall, status) in targets.items():
        check = check_of(build, target, args.build)
        rows.append((wall, check or "-", build, target, start - origin, status))
        if check is None:
            continue
        span = spans[check]
        span[0] = start if span[0] is None else min(span[0], start)
        span[1] = end if span[1] is None else max(span[1], end)
        if not is_parent(build, target, args.build):
            span[2] += wall
            span[3] += 1
        # a failed run inside a mutant is its kill, so only the CI's own
        # targets give the state
        if build == args.build:
            span[4] = span[4] or status

    out = [f"{'check':<9} {'state':<5} {'start':>6} {'end':>6} {'span':>6} {'busy':>7} {'targets':>7}"]
    failed = 0
    for check in checks:
        if check not in spans:
            out.append(f"{check:<9} {'NONE':<5} (no target ran)")
            failed = 1
            continue
        start, end, busy, count, status = spans[check]
        state = "FAIL" if status else "ok"
        out.append(f"{check:<9} {state:<5} {start - origin:6.0f} {end - origin:6.0f} "
                   f"{end - start:6.0f} {busy:7.0f} {count:7d}")
    out.append(f"{'total':<9} {'':<5} {0:6.0f} {finish - origin:6.0f} {finish - origin:6.0f} "
               f"{sum(span[2] for span in spans.values()):7.0f}")
    print("\n".join(out))

    table = [f"{'wall':>7} {'start':>6}  {'check':<9} {'build':<24} target"]
    for wall, check, build, target, offset, status in sorted(rows, reverse=True):
        mark = "  (failed)" if status else ""
        table.append(f"{wall:7.0f} {offset:6.0f}  {check:<9} {build:<24} {target}{mark}")
    pathlib.Path(args.targets).write_text("\n".join(table) + "\n")
    return failed


if __name__ == "__main__":
    sys.exit(main())
