# ============================================================================
# expect_assertion.py
# Pass a run that must end on one checker assertion
# ============================================================================

import pathlib
import re
import sys
import xml.etree.ElementTree as ET


def main(folder, label):
    run = pathlib.Path(folder)
    name = run.name
    rc_file, log, results = run / "sim.rc", run / "sim.log", run / "results.xml"
    for path in (rc_file, log, results):
        if not path.exists():
            print(f"FAIL {name}: no {path.name}")
            return 1

    cases = list(ET.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    if not cases or failed:
        print(f"FAIL {name}: test cases failed or missing: {failed or 'none ran'}")
        return 1

    # the run must stop on the named assertion of the bound checker and no other
    rc = int(rc_file.read_text().strip() or "0")
    fired = set(re.findall(r"u_checker\.(a_\w+)", log.read_text(errors="replace")))
    if rc == 0 or fired != {label}:
        print(f"FAIL {name}: exit {rc}, checker assertions {sorted(fired) or 'none'}, "
              f"expected {label} alone")
        return 1
    print(f"PASS {name} ({len(cases)} tests, {label} fired as required)")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        raise SystemExit("usage: expect_assertion.py RUN_FOLDER ASSERTION")
    sys.exit(main(sys.argv[1], sys.argv[2]))
