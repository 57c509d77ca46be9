# ============================================================================
# check_results.py
# Pass or fail one simulator run from its results
# ============================================================================

import pathlib
import sys
import xml.etree.ElementTree as ET


def main(folder):
    run = pathlib.Path(folder)
    log = run / "sim.log"
    rc_file = run / "sim.rc"
    if not rc_file.exists():
        print(f"FAIL {run.name}: no exit code")
        return 1
    rc = int(rc_file.read_text().strip() or "1")
    text = log.read_text(errors="replace") if log.exists() else ""

    # The simulator exits 1 on a failed assertion or $error, and 0 even when
    # a cocotb test failed, so both the exit code and the results are read.
    results = run / "results.xml"
    tests = failures = 0
    if results.exists():
        root = ET.parse(results).getroot()
        for case in root.iter("testcase"):
            tests += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failures += 1
                print(f"FAIL {run.name}: {case.get('name')}")
        if tests == 0:
            print(f"FAIL {run.name}: no test ran")
            return 1
    elif "cocotb" in text:
        print(f"FAIL {run.name}: no results file")
        return 1
    if rc != 0:
        print(f"FAIL {run.name}: simulator exit {rc}")
        for line in text.splitlines():
            if "ERROR" in line or "Error" in line or "error:" in line:
                print("  " + line.strip())
                break
        return 1
    if failures:
        return 1
    print(f"PASS {run.name}" + (f" ({tests} tests)" if tests else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
