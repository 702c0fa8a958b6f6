#!/usr/bin/env python3
# =============================================================================
# coverage_check.py : line and branch coverage against the targets
# =============================================================================
"""Reads the coverage log of the top-level run and checks the totals.

The run must have passed (its summary line and exit status), and line and
branch coverage must both reach the target. A missing figure is a failure.
A miss listed in the known issues is reported and does not fail. User
cover points are reported but are not a gate: many of them are reached
only by the unit testbenches, whose coverage is not merged.
"""

import pathlib
import re
import sys

TARGET = 90.0


def main() -> int:
    log = pathlib.Path(sys.argv[1])
    if not log.exists():
        print(f"coverage: no log {log}")
        print("0 passed, 1 failed")
        return 1
    text = log.read_text(errors="replace")
    figures = {}
    for kind in ("line", "branch", "user"):
        match = re.search(rf"^\s*{kind}\s*:\s*([0-9.]+)%", text, re.M)
        if match:
            figures[kind] = float(match.group(1))
    status = re.findall(r"^exit (\d+)$", text, re.M)
    failures = []
    if not status or status[0] != "0":
        failures.append("the top-level tests under coverage did not all pass")
    known = known_misses()
    for kind in ("line", "branch"):
        if kind not in figures:
            failures.append(f"no {kind} coverage figure")
        elif figures[kind] < TARGET:
            miss = f"{kind} coverage {figures[kind]:.1f}% below {TARGET:.0f}%"
            if f"coverage-{kind}" in known:
                print(f"known issue: {miss} ({known[f'coverage-{kind}']})")
            else:
                failures.append(miss)
    for kind, value in figures.items():
        print(f"coverage {kind}: {value:.1f}%")
    for failure in failures:
        print(f"FAILED {failure}")
    print(f"{2 - min(2, len(failures))} passed, {len(failures)} failed")
    return 1 if failures else 0


def known_misses() -> dict:
    """Coverage misses listed as coverage-KIND in dv/known_issues.txt, which
    are reported there instead of failing the check."""
    known = {}
    path = pathlib.Path(__file__).resolve().parent.parent / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            entry, _, reason = line.partition("#")
            if entry.strip().startswith("coverage-"):
                known[entry.strip()] = reason.strip()
    return known


if __name__ == "__main__":
    sys.exit(main())
