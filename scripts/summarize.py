#!/usr/bin/env python3
# =============================================================================
# summarize.py : totals of the test logs, known issues apart
# =============================================================================
"""Reads one log per test target and prints the totals.

A log counts only if it ends its run with a line 'N passed, M failed' and an
'exit 0' line written by the make recipe. A missing log, a missing line or a
non-zero exit is a failure. Targets listed in dv/known_issues.txt may fail
without failing the run, and are reported as known issues, except with
--strict, which a single run uses to fail on its own log.
"""

import pathlib
import re
import sys

RESULT = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed")
EXIT = re.compile(r"^exit (\d+)$")


def read_known(root: pathlib.Path) -> set:
    known = set()
    path = root / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    return known


def judge(log: pathlib.Path):
    if not log.exists():
        return 0, 1, "no log"
    passed = failed = None
    code = None
    for line in log.read_text(errors="replace").splitlines():
        match = RESULT.match(line.strip())
        if match:
            passed, failed = int(match.group(1)), int(match.group(2))
        match = EXIT.match(line.strip())
        if match:
            code = int(match.group(1))
    if passed is None:
        return 0, 1, "no result line"
    if code is None:
        return passed, max(failed, 1), "no exit status"
    if code != 0 and failed == 0:
        return passed, 1, f"exit {code}"
    return passed, failed, "" if failed == 0 else f"{failed} failed"


def main() -> int:
    args = sys.argv[1:]
    strict = bool(args) and args[0] == "--strict"
    if strict:
        args = args[1:]
    results = pathlib.Path(args[0])
    targets = args[1:]
    root = pathlib.Path(__file__).resolve().parent.parent
    known = set() if strict else read_known(root)
    total_passed = total_failed = 0
    broken = []
    for target in targets:
        passed, failed, why = judge(results / f"{target}.log")
        total_passed += passed
        if failed:
            if target in known:
                print(f"{target}: known issue ({why})")
                continue
            total_failed += failed
            broken.append(f"{target}: {why}")
        else:
            note = " (listed as a known issue, now passing)" if target in known else ""
            print(f"{target}: {passed} passed{note}")
    for line in broken:
        print(f"FAILED {line}")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
