# ============================================================================
# check_results.py
# Pass or fail one simulator run from its results
# ============================================================================

import pathlib
import sys
import xml.etree.ElementTree as ET

KNOWN_FILE = pathlib.Path(__file__).resolve().parent.parent / "dv" / "known_failures.txt"


def known_failures():
    """Target and test case pairs listed as known failures, with reasons."""
    known = {}
    if not KNOWN_FILE.exists():
        return known
    for line in KNOWN_FILE.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise SystemExit(f"FAIL known failures: unparsed line '{line}'")
        known[(fields[0], fields[1])] = fields[2]
    return known


def main(folder):
    run = pathlib.Path(folder)
    name = run.name
    known = known_failures()
    log = run / "sim.log"
    rc_file = run / "sim.rc"
    if not rc_file.exists():
        print(f"FAIL {name}: no exit code")
        return 1
    rc = int(rc_file.read_text().strip() or "1")
    text = log.read_text(errors="replace") if log.exists() else ""

    # The simulator exits 1 on a failed assertion or $error, and 0 even when
    # a cocotb test failed, so both the exit code and the results are read.
    results = run / "results.xml"
    tests = failures = listed = 0
    if results.exists():
        root = ET.parse(results).getroot()
        for case in root.iter("testcase"):
            tests += 1
            if case.find("failure") is None and case.find("error") is None:
                continue
            reason = known.get((name, case.get("name")))
            if reason is not None:
                listed += 1
                print(f"KNOWN {name}: {case.get('name')} fails, {reason}")
            else:
                failures += 1
                print(f"FAIL {name}: {case.get('name')}")
        if tests == 0:
            print(f"FAIL {name}: no test ran")
            return 1
    elif "cocotb" in text:
        print(f"FAIL {name}: no results file")
        return 1

    # An assertion cannot be tied to one cocotb test, so a nonzero exit is
    # accepted only where the list names the whole run
    if rc != 0:
        reason = known.get((name, "simulator-exit"))
        if reason is not None:
            listed += 1
            print(f"KNOWN {name}: simulator exit {rc}, {reason}")
        else:
            print(f"FAIL {name}: simulator exit {rc}")
            for line in text.splitlines():
                if "ERROR" in line or "Error" in line or "error:" in line:
                    print("  " + line.strip())
                    break
            return 1
    if failures:
        return 1
    summary = f" ({tests} tests" + (f", {listed} known failures" if listed else "") + ")"
    print(f"PASS {name}" + (summary if tests else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
