#!/usr/bin/env python3
# =============================================================================
# summary.py : one line of layout results per unit
# =============================================================================
"""Reads the reports of each unit laid out by make pnr and prints a table.

Usage: summary.py PNR_OUT UNIT...

A unit passes when every signal net is routed, the router reports no DRC
violation, no setup, hold, recovery or removal slack is negative at either
corner, every path between the two clocks of a unit that has both meets
its delay limit, every virtual port clock has a source latency and the
equivalence check exited 0. A missing report, a missing or empty check
(recovery, removal or one kind of crossing path) or a line that does not
parse fails the unit. The exit status is 1 if any unit fails.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ASYNC_CHECKS = ("recovery", "removal")
CROSSINGS = ("core_mac", "mac_core", "gray")

SLACK_LINE = re.compile(r"slack (\w+) (setup|hold) wns (-?[0-9.]+) tns (-?[0-9.]+)$")
NETS_LINE = re.compile(r"nets signal (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(r"cells logic (\d+) macros (\d+)$")
LATENCY_LINE = re.compile(r"latency (\w+) (?:none|early (-?[0-9.]+) late (-?[0-9.]+))$")
ASYNC_LINE = re.compile(r"(recovery|removal) (\w+) (?:none|wns (-?[0-9.]+) pins \d+ from \S+ to \S+)$")
CROSSING_LINE = re.compile(r"crossing (\w+) (\w+) (?:none|wns (-?[0-9.]+) ends (\d+) from \S+ to \S+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def read_keyed(path, keys):
    """Lines of 'key number'; every line must name one of keys."""
    values = {}
    for line in read_lines(path):
        match = re.fullmatch(r"(\w+) (-?\d+)", line)
        if not match or match.group(1) not in keys:
            raise ReportError(f"unparsed line in {path}: {line}")
        values[match.group(1)] = int(match.group(2))
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


def read_signoff(path):
    result = {"slack": {}, "latency": {}, "async": {}, "crossing": {}}
    for line in read_lines(path):
        if match := SLACK_LINE.fullmatch(line):
            corner, check, wns, tns = match.groups()
            result["slack"][(corner, check)] = (float(wns), float(tns))
        elif match := NETS_LINE.fullmatch(line):
            result["nets"] = int(match.group(1))
            result["unrouted"] = int(match.group(2))
        elif match := CELLS_LINE.fullmatch(line):
            result["cells"] = int(match.group(1))
            result["macros"] = int(match.group(2))
        elif match := LATENCY_LINE.fullmatch(line):
            clock, early, late = match.groups()
            result["latency"][clock] = None if early is None else (float(early), float(late))
        elif match := ASYNC_LINE.fullmatch(line):
            check, corner, wns = match.groups()
            result["async"][(corner, check)] = None if wns is None else float(wns)
        elif line == "crossing none":
            result["single_clock"] = True
        elif match := CROSSING_LINE.fullmatch(line):
            corner, kind, wns, ends = match.groups()
            result["crossing"][(corner, kind)] = None if wns is None else (float(wns), int(ends))
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in result["slack"]:
                raise ReportError(f"{path} lacks {check} slack at {corner}")
    for corner in CORNERS:
        for check in ASYNC_CHECKS:
            if (corner, check) not in result["async"]:
                raise ReportError(f"{path} lacks {check} slack at {corner}")
        if result.get("single_clock"):
            continue
        for kind in CROSSINGS:
            if (corner, kind) not in result["crossing"]:
                raise ReportError(f"{path} lacks the {kind} crossing paths at {corner}")
    if result.get("single_clock") and result["crossing"]:
        raise ReportError(f"{path} gives crossing paths and none")
    for key in ("nets", "cells"):
        if key not in result:
            raise ReportError(f"{path} lacks the {key} line")
    if "clk_core_port" not in result["latency"]:
        raise ReportError(f"{path} lacks the latency of clk_core_port")
    return result


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path} lacks {key}")
    return int(metrics[key])


def unit_row(out, unit):
    base = out / unit
    flow = base / "flow"
    top = f"bpdc_{unit}"
    row = {"unit": unit, "faults": []}

    steps = (
        ("synth", lambda: read_keyed(base / "synth" / "cells.txt", ["cells"])),
        ("flow_time", lambda: read_keyed(flow / "flow.time", ["seconds"])),
        ("signoff", lambda: read_signoff(flow / "reports" / "asap7" / top / "base" / "signoff.rpt")),
        ("drc", lambda: read_drc(flow / "logs" / "asap7" / top / "base" / "5_2_route.json")),
        ("equiv", lambda: read_keyed(base / "equiv" / "equiv.status", ["exit", "seconds"])),
    )
    for name, step in steps:
        try:
            row[name] = step()
        except (ReportError, ValueError, OSError) as error:
            row["faults"].append(str(error))

    if "signoff" in row:
        signoff = row["signoff"]
        for (corner, check), (wns, _) in signoff["slack"].items():
            if wns < 0:
                row["faults"].append(f"negative {check} slack at {corner}: {wns:.2f} ps")
        for (corner, check), wns in signoff["async"].items():
            if wns is None:
                row["faults"].append(f"no {check} check at {corner}")
            elif wns < 0:
                row["faults"].append(f"negative {check} slack at {corner}: {wns:.2f} ps")
        for (corner, kind), crossing in signoff["crossing"].items():
            if crossing is None:
                row["faults"].append(f"no {kind} crossing path at {corner}")
            elif crossing[0] < 0:
                row["faults"].append(f"{kind} crossing over its limit at {corner}: {crossing[0]:.2f} ps")
        if signoff["unrouted"]:
            row["faults"].append(f"{signoff['unrouted']} nets not routed")
        for clock, latency in signoff["latency"].items():
            if latency is None:
                row["faults"].append(f"no source latency on {clock}")
    if "drc" in row and row["drc"]:
        row["faults"].append(f"{row['drc']} router DRC violations")
    if "equiv" in row and row["equiv"]["exit"] != 0:
        row["faults"].append(f"equivalence exit {row['equiv']['exit']}")
    return row


def cell(row, *path, form="{}"):
    value = row
    for key in path:
        if not isinstance(value, dict) or key not in value:
            return "-"
        value = value[key]
    return form.format(value)


def slack_text(row, corner, check):
    if "signoff" not in row:
        return "-"
    wns, tns = row["signoff"]["slack"][(corner, check)]
    return f"{wns:.1f}/{tns:.1f}"


def async_text(row, corner, check):
    wns = row.get("signoff", {}).get("async", {}).get((corner, check))
    return "-" if wns is None else f"{wns:.1f}"


def crossing_text(row, corner):
    crossing = row.get("signoff", {}).get("crossing", {})
    values = [crossing.get((corner, kind)) for kind in CROSSINGS]
    if not any(values):
        return "-"
    return "/".join("-" if value is None else f"{value[0]:.1f}" for value in values)


def latency_text(row, clock):
    latency = row.get("signoff", {}).get("latency", {}).get(clock)
    if latency is None:
        return "-"
    return f"{latency[0]:.1f}/{latency[1]:.1f}"


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    out = Path(argv[1])
    rows = [unit_row(out, unit) for unit in argv[2:]]

    header = ("Unit", "Synth cells", "Layout cells", "Macros", "WC setup", "WC hold",
              "BC setup", "BC hold", "WC rec", "WC rem", "BC rec", "BC rem", "WC crossing",
              "BC crossing", "Port clock", "DRC", "Nets", "Unrouted", "Equiv", "Flow s",
              "Equiv s", "Result")
    lines = [header]
    for row in rows:
        lines.append((
            row["unit"],
            cell(row, "synth", "cells"),
            cell(row, "signoff", "cells"),
            cell(row, "signoff", "macros"),
            slack_text(row, "WC", "setup"),
            slack_text(row, "WC", "hold"),
            slack_text(row, "BC", "setup"),
            slack_text(row, "BC", "hold"),
            async_text(row, "WC", "recovery"),
            async_text(row, "WC", "removal"),
            async_text(row, "BC", "recovery"),
            async_text(row, "BC", "removal"),
            crossing_text(row, "WC"),
            crossing_text(row, "BC"),
            latency_text(row, "clk_core_port"),
            cell(row, "drc"),
            cell(row, "signoff", "nets"),
            cell(row, "signoff", "unrouted"),
            cell(row, "equiv", "exit", form="exit {}"),
            cell(row, "flow_time", "seconds"),
            cell(row, "equiv", "seconds"),
            "pass" if not row["faults"] else "FAIL",
        ))
    widths = [max(len(line[i]) for line in lines) for i in range(len(header))]
    print("Slack as WNS/TNS in ps, recovery and removal as WNS in ps, crossing as WNS in ps of")
    print("core to MAC/MAC to core/Gray pointers, port clock latency as early/late in ps")
    for line in lines:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    for row in rows:
        for fault in row["faults"]:
            print(f"{row['unit']}: {fault}")

    passed = sum(1 for row in rows if not row["faults"])
    print(f"pnr: {passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
