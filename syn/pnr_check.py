# ============================================================================
# pnr_check.py
# Verdict of a layout from the flow's metrics
# ============================================================================

import json
import pathlib
import sys


def main(log_dir):
    logs = pathlib.Path(log_dir)
    try:
        route = json.loads((logs / "5_2_route.json").read_text())
        final = json.loads((logs / "6_report.json").read_text())
    except (OSError, ValueError) as error:
        print(f"FAIL pnr: metrics unreadable ({error})")
        return 1
    checks = [
        ("setup worst slack (ps)", final.get("finish__timing__setup__ws"), lambda v: v >= 0),
        ("hold worst slack (ps)", final.get("finish__timing__hold__ws"), lambda v: v >= 0),
        ("setup violations", final.get("finish__timing__drv__setup_violation_count"), lambda v: v == 0),
        ("hold violations", final.get("finish__timing__drv__hold_violation_count"), lambda v: v == 0),
        ("router DRC errors", route.get("detailedroute__route__drc_errors"), lambda v: v == 0),
        ("flow errors", final.get("finish__flow__errors__count"), lambda v: v == 0),
    ]
    failed = 0
    for name, value, good in checks:
        verdict = "ok" if value is not None and good(value) else "FAIL"
        failed += verdict == "FAIL"
        print(f"  {name:24} {value!s:>12}  {verdict}")
    print(("FAIL" if failed else "PASS") + " pnr")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
