#!/usr/bin/env python3
# =============================================================================
# coverage_check.py : line, branch and cover points against the targets
# =============================================================================
"""Checks the coverage of the top-level run and of the unit testbenches.

Usage: coverage_check.py LOG POINTS [UNIT_LOG UNIT_POINTS...]

LOG is the coverage log of the top-level runs and POINTS their merged point
file. UNIT_LOG is the summary of the unit testbench runs under coverage and
UNIT_POINTS their point files. Every run must have passed (its summary line
and exit status), and line and branch coverage of the top-level runs must
both reach the target. The unit runs add no line or branch figure. A missing
figure is a failure. A line or branch miss listed in the known issues as
coverage-KIND is reported and does not fail.

Every cover property of the RTL (the BPDC_COVER macro) is a cover point,
named MODULE.LABEL and reached when any instance of the module reaches it,
in a top-level run or in a unit run.
A point that is not reached fails unless dv/cover_unreached.txt lists it
with a reason. A listed point that is reached, or that names no cover
property, also fails, so the list stays true.
"""

import pathlib
import re
import sys

TARGET = 90.0
ROOT = pathlib.Path(__file__).resolve().parent.parent
COVER_MACRO = re.compile(r"`BPDC_COVER\(\s*(\w+)\s*,")


def main() -> int:
    if len(sys.argv) < 3 or len(sys.argv) == 4:
        print(__doc__.splitlines()[2])
        print("0 passed, 1 failed")
        return 1
    log = pathlib.Path(sys.argv[1])
    points = [pathlib.Path(sys.argv[2])] + [pathlib.Path(p) for p in sys.argv[4:]]
    unit_log = pathlib.Path(sys.argv[3]) if len(sys.argv) > 3 else None
    failures = []
    failed_checks = set()
    figures = {}

    # Run and totals
    if not log.exists():
        failures.append(f"no log {log}")
        text = ""
    else:
        text = log.read_text(errors="replace")
    for kind in ("line", "branch", "user"):
        match = re.search(rf"^\s*{kind}\s*:\s*([0-9.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if match:
            figures[kind] = (float(match.group(1)), int(match.group(2)), int(match.group(3)))
    status = re.findall(r"^exit (\d+)$", text, re.M)
    if not status or status[0] != "0":
        failures.append("the top-level tests under coverage did not all pass")
        failed_checks.add("run")
    if re.search(r"^merge failed$", text, re.M):
        failures.append("a merge or annotation of the point files failed")
        failed_checks.add("run")
    if unit_log is not None:
        unit_text = unit_log.read_text(errors="replace") if unit_log.exists() else ""
        unit_status = re.findall(r"^exit (\d+)$", unit_text, re.M)
        if not unit_status or unit_status[0] != "0":
            failures.append("the unit testbenches under coverage did not all pass")
            failed_checks.add("run")

    # Line and branch
    known = known_misses()
    for kind in ("line", "branch"):
        if kind not in figures:
            failures.append(f"no {kind} coverage figure")
            failed_checks.add(kind)
            continue
        value, hit, total = figures[kind]
        print(f"coverage {kind}: {value:.1f}% ({hit} of {total} points)")
        if value < TARGET:
            miss = f"{kind} coverage {value:.1f}% below {TARGET:.0f}%"
            if f"coverage-{kind}" in known:
                print(f"known issue: {miss} ({known[f'coverage-{kind}']})")
            else:
                failures.append(miss)
                failed_checks.add(kind)

    # Cover points
    cover_failures = check_cover_points(points)
    if cover_failures:
        failures += cover_failures
        failed_checks.add("cover")

    # One result per check: run, line, branch, cover points
    for failure in failures:
        print(f"FAILED {failure}")
    print(f"{4 - len(failed_checks)} passed, {len(failed_checks)} failed")
    return 1 if failures else 0


def check_cover_points(point_files: list) -> list:
    """Compares the cover properties reached in any of the point files with
    the RTL and the list of unreached points, and returns the failures."""
    failures = []
    declared = declared_cover_points()
    if not declared:
        return ["no cover property found in the RTL"]
    counts = {}
    for points in point_files:
        if not points.exists():
            failures.append(f"no point file {points}")
            continue
        for line_number, line in enumerate(points.read_text(errors="replace").splitlines(), 1):
            if not line.startswith("C '"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                failures.append(f"unparsed line {line_number} of {points}")
                continue
            fields = dict(
                item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item
            )
            if fields.get("t") != "user":
                continue
            module = pathlib.Path(fields.get("f", "")).stem
            name = f"{module}.{fields.get('o', '')}"
            counts[name] = counts.get(name, 0) + int(match.group(2))
    if failures:
        return failures

    listed = unreached_list()
    reached = [name for name in declared if counts.get(name, 0) > 0]
    missed = [name for name in declared if counts.get(name, 0) == 0]
    print(f"cover points: {len(reached)} of {len(declared)} reached")
    for name in missed:
        if name not in counts:
            state = "not in the point file"
        else:
            state = "not reached"
        if name in listed:
            print(f"listed: {name} {state} ({listed[name]})")
        else:
            failures.append(f"cover point {name} {state} and not listed")
    for name, reason in listed.items():
        if not reason:
            failures.append(f"listed cover point {name} has no reason")
        if name not in declared:
            failures.append(f"listed cover point {name} is no cover property of the RTL")
        elif counts.get(name, 0) > 0:
            failures.append(f"listed cover point {name} is reached ({counts[name]} times)")
    for name in sorted(set(counts) - set(declared)):
        print(f"cover point {name} in the point file is not in the RTL")
    return failures


def declared_cover_points() -> list:
    """MODULE.LABEL of every cover macro of the RTL, one module per file."""
    names = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        for label in COVER_MACRO.findall(path.read_text(errors="replace")):
            names.append(f"{path.stem}.{label}")
    return names


def unreached_list() -> dict:
    """Cover points that the run does not reach, each with its reason."""
    listed = {}
    path = ROOT / "dv" / "cover_unreached.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            entry, _, reason = line.partition("#")
            if entry.strip():
                listed[entry.strip()] = reason.strip()
    return listed


def known_misses() -> dict:
    """Coverage misses listed as coverage-KIND in dv/known_issues.txt, which
    are reported there instead of failing the check."""
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            entry, _, reason = line.partition("#")
            if entry.strip().startswith("coverage-"):
                known[entry.strip()] = reason.strip()
    return known


if __name__ == "__main__":
    sys.exit(main())
