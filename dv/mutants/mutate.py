# ============================================================================
# mutate.py
# Draw, apply and run one-line RTL mutants
# ============================================================================
"""Deliberate one-line faults in a copy of the RTL, to show that tests fail.

Commands:

  draw --units order,alloc --count N
      Draws N lines from the units' RTL files with shuf and a fixed random
      source, half of them control lines (if, case, and assignments to
      valid, ready, state and enables), picks one operator of the fixed list
      for each and appends the rows to mutants.csv. Rows already in the table
      stay as they are; a line already drawn is not drawn again.
      Example, once the RTL of every unit has landed:
          python3 dv/mutants/mutate.py draw --units ingress,order,alloc,lcache,axim,level,root,evq,csr --count 30

      With --since REV only lines added or changed since git revision REV
      are drawn, so that a later draw covers new logic.

  relocate
      Moves each row whose line was shifted by edits above it to the one
      line that still holds its old text. A row whose text is found on no
      line, or on several, is left as it is and fails its run.

  list
      Prints the table with each row's state (enabled or not).

  check
      Fails on more than two waivers or an enabled unit with no row. A run
      without --ids makes the same check.

  run [--ids M01,M02] [--jobs N] [--wall-seconds S]
      Applies each mutant of an enabled unit to a copy of rtl/ under
      build/mutants/ID/ and runs its test target against the copy
      (make TEST RTL_DIR=COPY), which stops at its first failing case. A
      mutant is killed when its test fails, which includes the test's own
      cycle watchdog. A mutant that does not
      build, whose line is gone, whose test passes, or that runs past the
      wall-clock limit is not killed, and the run fails.

Units are enabled in units.csv once their own tests pass.
"""

import argparse
import csv
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
MUTANTS_CSV = HERE / "mutants.csv"
UNITS_CSV = HERE / "units.csv"
WAIVERS_CSV = HERE / "waivers.csv"
RTL = ROOT / "rtl"
FIELDS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]
SEED = "uglich-tmu mutants"

# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------


def read_csv(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_mutants(rows):
    with open(MUTANTS_CSV, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_units():
    return {row["unit"]: row for row in read_csv(UNITS_CSV)}


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule|import\b|package\b|endpackage|"
    r"input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|localparam\b|"
    r"parameter\b|typedef\b|function\b|endfunction|task\b|endtask|return\b|"
    r"begin\b|end\b|else\s*begin\s*$|endcase|default\s*:\s*begin\s*$|"
    r"always|initial\b|generate\b|endgenerate|genvar\b|for\b|[a-z_]+\s*:\s*(assert|cover|assume)\b|"
    r"\$error|\$fatal|\)\s*;|\);|\.\w+\s*\()"
)
CONTROL = re.compile(
    r"^\s*(if\b|else\s+if\b|case\b|unique\s+case\b|priority\s+case\b)|"
    r"^\s*(assign\s+)?[\w.\[\]]*(valid|ready|state|_en|enable|_we)(_[a-z0-9]+)?\b(\[[^\]]*\])?\s*(<=|=)[^=]"
)
OPERATOR_HINT = re.compile(r"==|!=|<|>|\+|-|&|\||!|\b\d+\b|\bif\b|(<=|=)")


def unit_files(unit):
    return sorted(
        path for path in RTL.glob(f"utm_{unit}*.sv")
        if not path.name.endswith("_checker.sv")
    )


def added_lines(path, since):
    """Numbers of the lines of path added or changed since git revision since."""
    result = subprocess.run(
        ["git", "diff", "-U0", since, "--", str(path.relative_to(ROOT))],
        cwd=ROOT, capture_output=True, text=True, check=True,
    )
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        first, length = int(hunk.group(1)), int(hunk.group(2) or 1)
        numbers.update(range(first, first + length))
    return numbers


def candidates(units, since=None):
    control, other = [], []
    for unit in units:
        for path in unit_files(unit):
            fresh = added_lines(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if fresh is not None and number not in fresh:
                    continue
                if SKIP.match(text) or not OPERATOR_HINT.search(text):
                    continue
                if not mutations(text):
                    continue
                entry = f"{unit}\t{path.relative_to(ROOT)}\t{number}"
                (control if CONTROL.search(text) else other).append(entry)
    return control, other


def random_source(path):
    """A fixed byte stream for shuf, so that a draw can be repeated."""
    with open(path, "wb") as handle:
        for counter in range(1 << 14):
            handle.write(hashlib.sha256(f"{SEED}:{counter}".encode()).digest())


def shuffle(entries, count, source):
    if not entries or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


# ----------------------------------------------------------------------------
# Operators, in a fixed order
# ----------------------------------------------------------------------------


def outside_brackets(pattern, body):
    """First match of pattern that lies outside [...] selects."""
    depth = 0
    depths = []
    for char in body:
        depth += char == "["
        depths.append(depth)
        depth -= char == "]"
    for match in re.finditer(pattern, body):
        if depths[match.start()] == 0:
            return match
    return None


def split_assignment(text):
    """Index where the expression starts, after a blocking or nonblocking =."""
    if not re.match(r"^\s*(assign\s+)?[A-Za-z_]", text) or re.match(r"^\s*(if|else|case)\b", text):
        return 0
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and text[index + 1:index + 2] != "=":
            if index > 0 and text[index - 1] in "=!>":
                continue
            return index + 1
    return 0


def op_invert_condition(text):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match:
        return None
    return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def op_swap_equality(text):
    for old, new in (("==", "!="), ("!=", "==")):
        index = text.find(old)
        if index >= 0:
            return text[:index] + new + text[index + 2:]
    return None


def op_swap_less(text):
    start = split_assignment(text)
    body = text[start:]
    match = outside_brackets(r"(?<![<>=!])<=(?!=)|(?<![<>])<(?![<=])", body)
    if not match:
        return None
    new = "<" if match.group(0) == "<=" else "<="
    return text[:start] + body[:match.start()] + new + body[match.end():]


def op_swap_plus_minus(text):
    start = split_assignment(text)
    body = text[start:]
    match = outside_brackets(r"(?<![+\-\[:'])[+\-](?![+\-:=])(?=\s*[\w(])", body)
    if not match or body[:match.start()].strip() == "":
        return None
    new = "-" if match.group(0) == "+" else "+"
    return text[:start] + body[:match.start()] + new + body[match.end():]


def op_swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        index = text.find(old)
        if index >= 0:
            return text[:index] + new + text[index + 2:]
    start = split_assignment(text)
    body = text[start:]
    match = re.search(r"(?<![&|~(^])[&|](?![&|=])(?=\s*[\w(~!])", body)
    if not match:
        return None
    new = "|" if match.group(0) == "&" else "&"
    return text[:start] + body[:match.start()] + new + body[match.end():]


def op_constant_off_by_one(text):
    start = split_assignment(text)
    body = text[start:]
    match = outside_brackets(r"(\d+'[dD])?(?<![\w'.])(\d+)(?![\w'.])", body)
    if not match:
        return None
    value = int(match.group(2))
    new = (match.group(1) or "") + str(value + 1 if value == 0 else value - 1)
    return text[:start] + body[:match.start()] + new + body[match.end():]


def op_drop_term(text):
    match = re.search(r"\s*(&&|\|\|)\s*(!?[\w.\[\]]+)(?=\s*[);]|\s*$)", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def op_stuck_enable(text):
    match = re.match(
        r"^(\s*(assign\s+)?[\w.\[\]]*(valid|ready|_en|enable|_we)(_[a-z0-9]+)?\b(\[[^\]]*\])?"
        r"\s*(<=|=)\s*)([^;]+);", text)
    if not match or match.group(7).strip() in ("1'b0", "'0", "0"):
        return None
    return match.group(1) + "1'b0;" + text[match.end():]


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_equality", op_swap_equality),
    ("swap_less", op_swap_less),
    ("swap_plus_minus", op_swap_plus_minus),
    ("swap_and_or", op_swap_and_or),
    ("constant_off_by_one", op_constant_off_by_one),
    ("drop_term", op_drop_term),
    ("stuck_enable", op_stuck_enable),
]


def mutations(text):
    """Every operator that changes the code of the line, comments kept."""
    code, mark, comment = text.partition("//")
    if "rst_n" in code or re.search(r"begin\s*:\s*g_", code):
        return []
    result = []
    for name, operator in OPERATORS:
        new = operator(code.rstrip())
        if new is not None and new != code.rstrip():
            result.append((name, new + (" " + mark + comment if mark else "")))
    return result


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------


def command_draw(args):
    units = read_units()
    chosen = [unit.strip() for unit in args.units.split(",") if unit.strip()]
    for unit in chosen:
        if unit not in units:
            sys.exit(f"mutate: unknown unit {unit}")
        if not unit_files(unit):
            sys.exit(f"mutate: no RTL files for unit {unit}")
    rows = read_csv(MUTANTS_CSV) if MUTANTS_CSV.exists() else []
    drawn = {(row["file"], row["line"]) for row in rows}
    control, other = candidates(chosen, args.since)
    control = [entry for entry in control if tuple(entry.split("\t")[1:]) not in drawn]
    other = [entry for entry in other if tuple(entry.split("\t")[1:]) not in drawn]
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "random"
        random_source(source)
        picked = shuffle(control, args.count // 2, source)
        picked += shuffle(other, args.count - len(picked), source)
    number = max([int(row["id"][1:]) for row in rows] or [0])
    for entry in picked:
        unit, file, line = entry.split("\t")
        text = (ROOT / file).read_text().splitlines()[int(line) - 1]
        options = mutations(text)
        digest = hashlib.sha256(f"{SEED}:{file}:{line}".encode()).digest()
        name, new = options[digest[0] % len(options)]
        number += 1
        rows.append({
            "id": f"M{number:02d}", "unit": unit, "file": file, "line": line,
            "operator": name, "old": text.strip(), "new": new.strip(),
            "test": units[unit]["test"],
        })
        print(f"M{number:02d} {file}:{line} {name}")
    write_mutants(rows)


def spaced(code):
    """Code with its white space folded, so that a row still finds its line
    after the formatter has aligned it again."""
    return " ".join(code.split())


def command_relocate(_args):
    """Moves each row to its line where edits above it shifted the line."""
    rows = read_csv(MUTANTS_CSV)
    for row in rows:
        lines = [spaced(text) for text in (ROOT / row["file"]).read_text().splitlines()]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == spaced(row["old"]):
            continue
        matches = [index + 1 for index, text in enumerate(lines) if text == spaced(row["old"])]
        if len(matches) == 1:
            print(f"{row['id']} {row['file']}: line {number} moved to {matches[0]}")
            row["line"] = str(matches[0])
        else:
            print(f"{row['id']} {row['file']}:{number}: {len(matches)} lines match, left as it is")
    write_mutants(rows)


def command_list(_args):
    units = read_units()
    for row in read_csv(MUTANTS_CSV):
        state = "enabled" if units[row["unit"]]["enabled"] == "yes" else "not enabled"
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} {row['test']} ({state})")


def apply_mutant(row, folder):
    copy = folder / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(RTL, copy)
    target = copy / pathlib.Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or spaced(lines[number - 1]) != spaced(row["old"]):
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def read_waivers():
    """Survivors that no test can kill, each with its reason; two at most."""
    if not WAIVERS_CSV.exists():
        return {}
    return {row["id"]: row["reason"] for row in read_csv(WAIVERS_CSV)}


def run_mutant(row, wall_seconds, waivers):
    folder = ROOT / "build" / "mutants" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    name = f"mutant-{row['id']}"
    if not row["test"]:
        return f"FAIL {name}: no test target in the table"
    if not apply_mutant(row, folder):
        return f"FAIL {name}: line {row['file']}:{row['line']} is gone, remove the row"
    make = ["make", "--no-print-directory", "-C", str(ROOT),
            f"RTL_DIR={folder / 'rtl'}", f"BUILD={folder.relative_to(ROOT)}"]
    target = row["test"].removeprefix("test-")
    build = subprocess.run(make + [f"compile-{target}"], capture_output=True, text=True)
    if build.returncode != 0:
        return f"FAIL {name}: does not build, remove the row ({folder}/test/{target}/compile.log)"
    # The test runs in a process group of its own, so that a time-out ends
    # the simulator too and not only make.
    # The bench stops at its first failing case, which is the kill.
    test = subprocess.Popen(make + [f"test-{target}"], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True,
                            env=dict(os.environ, UTM_STOP_AT_FAIL="1"))
    try:
        test.communicate(timeout=wall_seconds)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.communicate()
        return f"FAIL {name}: test-{target} ran past {wall_seconds} s, not a kill"
    if test.returncode != 0:
        return f"PASS {name}: killed by test-{target}"
    if row["id"] in waivers:
        return f"WAIVED {name}: survived test-{target}, {waivers[row['id']]}"
    return f"FAIL {name}: survived test-{target} ({row['file']}:{row['line']} {row['operator']})"


def table_faults(rows, units, waivers):
    """Faults of the table as a whole, printed; returns their number."""
    failed = 0
    if len(waivers) > 2:
        print(f"FAIL mutants: {len(waivers)} waivers, at most two are allowed")
        failed += 1
    for unit, entry in units.items():
        if entry["enabled"] == "yes" and not any(row["unit"] == unit for row in rows):
            print(f"FAIL mutants-{unit}: unit enabled with no mutant drawn")
            failed += 1
    return failed


def command_check(_args):
    failed = table_faults(read_csv(MUTANTS_CSV), read_units(), read_waivers())
    if not failed:
        print("PASS mutants-table")
    return 1 if failed else 0


def command_run(args):
    units = read_units()
    rows = read_csv(MUTANTS_CSV)
    waivers = read_waivers()
    failed = 0
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
        for name in sorted(wanted - {row["id"] for row in rows}):
            print(f"FAIL mutant-{name}: not in the table")
            failed += 1
    else:
        failed += table_faults(rows, units, waivers)
    enabled = [row for row in rows if units[row["unit"]]["enabled"] == "yes"]
    if not enabled:
        print(f"mutants: {len(rows)} in the table, none of an enabled unit")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for verdict in pool.map(lambda row: run_mutant(row, args.wall_seconds, waivers), enabled):
            print(verdict, flush=True)
            failed += verdict.startswith("FAIL")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(
        description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw = commands.add_parser("draw", help="append newly drawn mutants to the table")
    draw.add_argument("--units", required=True, help="comma-separated unit names")
    draw.add_argument("--count", type=int, required=True, help="number of lines to draw")
    draw.add_argument("--since", help="draw only lines added since this git revision")
    commands.add_parser("list", help="print the table")
    commands.add_parser("relocate", help="follow rows whose line moved")
    commands.add_parser("check", help="check the table as a whole, as run does without --ids")
    run = commands.add_parser("run", help="apply and run the mutants of enabled units")
    run.add_argument("--ids", help="comma-separated mutant ids")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--wall-seconds", type=int, default=600)
    args = parser.parse_args()
    handler = {"draw": command_draw, "list": command_list, "relocate": command_relocate,
               "check": command_check, "run": command_run}[args.command]
    return handler(args) or 0


if __name__ == "__main__":
    sys.exit(main())
