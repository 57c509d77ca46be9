# ============================================================================
# pnr_check.py
# Verdict of a layout from the flow's reports
# ============================================================================

import json
import pathlib
import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?)"

# Sections of the final report read line by line: every line must match
SHORT_SECTIONS = {
    "report_tns": re.compile(rf"tns (max|min) {NUMBER}$"),
    "report_wns": re.compile(rf"wns (max|min) {NUMBER}$"),
    "report_worst_slack": re.compile(rf"worst slack (max|min) {NUMBER}$"),
    "setup_violation_count": re.compile(r"setup violation count (\d+)$"),
    "hold_violation_count": re.compile(r"hold violation count (\d+)$"),
    "max_slew_violation_count": re.compile(r"max slew violation count (\d+)$"),
    "max_cap_violation_count": re.compile(r"max cap violation count (\d+)$"),
    "max_fanout_violation_count": re.compile(r"max fanout violation count (\d+)$"),
}

# Sections that hold the worst path of each group: the worst of them is read
PATH_SECTIONS = ("report_checks -path_delay max", "report_checks -path_delay min")
CORNER = re.compile(r"^Corner: (\S+)$")
SLACK = re.compile(rf"^\s*{NUMBER}\s+slack \((MET|VIOLATED)\)$")


def sections(text):
    """{title: lines} of a flow report, titles without the stage prefix."""
    found = {}
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.startswith("=====") and index + 2 < len(lines) and lines[index + 2].startswith("-----"):
            title = lines[index + 1].split(" ", 1)[1]
            body = []
            for follow in lines[index + 3:]:
                if follow.startswith("====="):
                    break
                body.append(follow)
            found[title] = body
    return found


def read_report(path):
    """Figures of the final report, or a list of faults."""
    figures, faults = {}, []
    found = sections(path.read_text())
    for title, pattern in SHORT_SECTIONS.items():
        if title not in found:
            faults.append(f"section '{title}' missing")
            continue
        for line in filter(str.strip, found[title]):
            match = pattern.match(line.strip())
            if not match:
                faults.append(f"section '{title}': unparsed line '{line.strip()}'")
            else:
                figures[(title,) + match.groups()[:-1]] = float(match.groups()[-1])
    for title in PATH_SECTIONS:
        body = found.get(title)
        corners = [m.group(1) for m in map(CORNER.match, body or []) if m]
        slacks = [float(m.group(1)) for m in map(SLACK.match, body or []) if m]
        if not slacks or len(corners) != len(slacks):
            faults.append(f"section '{title}': missing or unparsed worst path")
        else:
            worst = min(range(len(slacks)), key=slacks.__getitem__)
            figures[(title, "corner")] = corners[worst]
            figures[(title, "slack")] = slacks[worst]
    return figures, faults


def read_corners(path, corners):
    """{(check, corner): worst slack} of the corner report, or a list of faults."""
    figures, faults = {}, []
    found = sections(path.read_text())
    for corner in corners:
        for check in ("setup", "hold"):
            title = f"{check} {corner}"
            body = found.get(title)
            if body is None:
                faults.append(f"section '{title}' missing")
                continue
            slacks = [float(m.group(1)) for m in map(SLACK.match, body) if m]
            if not slacks:
                faults.append(f"section '{title}': no path with a slack")
            else:
                figures[(check, corner)] = min(slacks)
    return figures, faults


def main(log_dir, report_dir, corners):
    logs, reports = pathlib.Path(log_dir), pathlib.Path(report_dir)
    try:
        route = json.loads((logs / "5_2_route.json").read_text())
        final = json.loads((logs / "6_report.json").read_text())
        figures, faults = read_report(reports / "6_finish.rpt")
        corner_figures, corner_faults = read_corners(reports / "6_corners.rpt", corners)
    except (OSError, ValueError) as error:
        print(f"FAIL pnr: reports unreadable ({error})")
        return 1

    setup_path = PATH_SECTIONS[0]
    hold_path = PATH_SECTIONS[1]
    checks = [
        ("setup worst slack (ps)", final.get("finish__timing__setup__ws"), lambda v: v >= 0),
        ("hold worst slack (ps)", final.get("finish__timing__hold__ws"), lambda v: v >= 0),
        ("setup violations", figures.get(("setup_violation_count",)), lambda v: v == 0),
        ("hold violations", figures.get(("hold_violation_count",)), lambda v: v == 0),
        ("max slew violations", figures.get(("max_slew_violation_count",)), lambda v: v == 0),
        ("max cap violations", figures.get(("max_cap_violation_count",)), lambda v: v == 0),
        ("max fanout violations", figures.get(("max_fanout_violation_count",)), lambda v: v == 0),
        ("max slew (metric)", final.get("finish__timing__drv__max_slew"), lambda v: v == 0),
        ("max cap (metric)", final.get("finish__timing__drv__max_cap"), lambda v: v == 0),
        ("max fanout (metric)", final.get("finish__timing__drv__max_fanout"), lambda v: v == 0),
        ("worst setup path (ps)", figures.get((setup_path, "slack")), lambda v: v >= 0),
        ("worst hold path (ps)", figures.get((hold_path, "slack")), lambda v: v >= 0),
        ("router DRC errors", route.get("detailedroute__route__drc_errors"), lambda v: v == 0),
        ("flow errors", final.get("finish__flow__errors__count"), lambda v: v == 0),
    ]
    for corner in corners:
        for check in ("setup", "hold"):
            checks.append((f"{check} at {corner} (ps)", corner_figures.get((check, corner)), lambda v: v >= 0))
    faults += corner_faults
    failed = 0
    for fault in faults:
        failed += 1
        print(f"  {fault}  FAIL")
    for name, value, good in checks:
        verdict = "ok" if value is not None and good(value) else "FAIL"
        failed += verdict == "FAIL"
        print(f"  {name:24} {value!s:>12}  {verdict}")
    for path in PATH_SECTIONS:
        corner = figures.get((path, "corner"))
        if corner not in corners:
            failed += 1
            print(f"  {path}: corner {corner} is not one of {' '.join(corners)}  FAIL")
        else:
            print(f"  {path}: worst at corner {corner}")
    print(("FAIL" if failed else "PASS") + " pnr")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], sys.argv[3:]))
