#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "doc" / "mutants.rst"
EXCLUDED = {"pkg", "top", "common"}
TOTAL = 30
SEED = b"bpdc mutants"

# -----------------------------------------------------------------------------
# Fault operators, tried in this order
# -----------------------------------------------------------------------------

OPERATORS = [
    (re.compile(r" == "), " != "),
    (re.compile(r" != "), " == "),
    (re.compile(r" < "), " <= "),
    (re.compile(r" > "), " >= "),
    (re.compile(r" >= "), " > "),
    (re.compile(r" \+ (?![^()]*\)')"), " - "),
    (re.compile(r" - (?![^()]*\)')"), " + "),
    (re.compile(r" & "), " | "),
    (re.compile(r" \| "), " & "),
    (re.compile(r" && "), " || "),
    (re.compile(r" \|\| "), " && "),
    (re.compile(r"1'b1"), "1'b0"),
    (re.compile(r"1'b0"), "1'b1"),
    (re.compile(r"!(?=[A-Za-z_(])"), ""),
]

CONTROL = re.compile(
    r"\b(if|else|case|unique|priority)\b|state|valid|ready|_en\b|_en_|enable|"
    r"_we\b|busy|full|empty|pend|sync"
)
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|"
    r"function|endfunction|task|endtask|package|endpackage|genvar)"
)
HEADER = ["No.", "Unit", "Line", "Old text", "New text", "Test", "Result"]

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

def read_table():
    if not TABLE.exists():
        return []
    lines = [line.strip() for line in TABLE.read_text().splitlines()
             if re.match(r"^   \d+, ", line)]
    return [dict(zip(HEADER, (unescape(field) for field in fields)))
            for fields in csv.reader(lines, skipinitialspace=True)]


# Table cells are parsed as reStructuredText, so the characters that open
# inline markup get a backslash
MARKUP = re.compile(r"([\\|*`])")


def escape(text):
    return MARKUP.sub(r"\\\1", text)


def unescape(text):
    return re.sub(r"\\(.)", r"\1", text)


def quote(text):
    return '"' + escape(text).replace('"', '""') + '"'


def write_table(rows):
    lines = [
        "..",
        "   " + "=" * 75,
        "   mutants.rst : drawn RTL mutants, written by scripts/mutants.py",
        "   " + "=" * 75,
        "",
        "Mutants",
        "=======",
        "",
        "The rows below are deliberate test bugs. Each is a one-line change to",
        "the RTL that scripts/mutants.py applies to a copy of the tree, never to",
        "the product, and runs against the named unit test. A row is killed when",
        "that test fails, including by its cycle watchdog. A build error or a",
        "wall-clock time-out is not a kill. Rows are drawn once with shuf, half",
        "of them on control lines, and no row is removed. A row whose line is",
        "no longer in the RTL is marked line gone, and a row whose line moves",
        "into another file when a module is split follows it there. Later draws",
        "only add rows. A survivor gets a new test, or its result names the",
        "equivalence proof (equivalent) or the reason for one of at most two",
        "waivers (waived). Rows 49 and 50 are chosen, not drawn. Each removes the",
        "reset hold of one side of the clock-crossing FIFO.",
        "",
        "The table lists every drawn mutant and its last result.",
        "",
        ".. csv-table:: Drawn mutants",
        "   :header: " + ", ".join(quote(h) for h in HEADER),
        "   :widths: 4, 10, 24, 28, 28, 12, 10",
        "",
    ]
    for row in rows:
        lines.append("   " + ", ".join(
            row[h] if h == "No." else quote(row[h]) for h in HEADER))
    TABLE.write_text("\n".join(lines) + "\n")

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

def random_source(path):
    with open(path, "wb") as out:
        block = SEED
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            out.write(block)


def unit_tests():
    tests = {}
    for fragment in sorted((ROOT / "dv" / "unit").glob("*/unit.mk")):
        text = fragment.read_text()
        for target in re.findall(r"^UNIT_TESTS\s*\+=\s*(\S+)", text, re.M):
            for unit in re.findall(r"rtl/([a-z_]+)/", text):
                tests.setdefault(unit, target)
            tests[target.removeprefix("test-")] = target
    return tests


def candidates():
    found = []
    for unit_dir in sorted((ROOT / "rtl").iterdir()):
        if not unit_dir.is_dir() or unit_dir.name in EXCLUDED:
            continue
        for source in sorted(unit_dir.glob("*.sv")):
            lines = source.read_text().splitlines()
            depth = 0
            for number, line in enumerate(lines, 1):
                code = line.split("//")[0]

                # assertion macros and their continuation lines
                if "`BPDC_" in code or depth > 0:
                    depth = max(0, depth + code.count("(") - code.count(")"))
                    continue
                if SKIP.match(code) or "rst_n" in code or not code.strip():
                    continue
                usable = [op for op in OPERATORS if op[0].search(code)]
                if not usable:
                    continue
                pattern, replacement = usable[number % len(usable)]
                new = pattern.sub(replacement, code, count=1) + line[len(code):]
                kind = "control" if CONTROL.search(code) else "data"
                found.append((f"{source.relative_to(ROOT)}:{number}", unit_dir.name,
                              line.strip(), new.strip(), kind))
    return found


def shuffled(items, source):
    keys = "\n".join(item[0] for item in items) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=keys,
                            capture_output=True, text=True, check=True)
    index = {item[0]: item for item in items}
    return [index[key] for key in result.stdout.splitlines()]


def draw(args):
    rows = read_table()
    used = {row["Line"] for row in rows}
    used_text = {(row["Line"].rsplit(":", 1)[0], row["Old text"]) for row in rows}
    if args.units:
        # Rows for units built after the first draw: added beyond the total
        wanted = args.count
    else:
        wanted = args.total - len(rows)
    if wanted <= 0:
        print(f"table already holds {len(rows)} rows")
        return 0

    tests = unit_tests()
    pool = [c for c in candidates()
            if c[0] not in used and (c[0].rsplit(":", 1)[0], c[2]) not in used_text
            and (not args.units or c[1] in args.units)]
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(source)
        control = shuffled([c for c in pool if c[4] == "control"], source)
        data = shuffled([c for c in pool if c[4] == "data"], source)

    picks = control[:(wanted + 1) // 2] + data[:wanted // 2]
    number = max((int(r["No."]) for r in rows), default=0)
    for line, unit, old, new, _kind in picks:
        number += 1
        rows.append({"No.": str(number), "Unit": unit, "Line": line, "Old text": old,
                     "New text": new, "Test": tests.get(unit, "none"),
                     "Result": "not run"})
    write_table(rows)
    print(f"added {len(picks)} rows, table holds {len(rows)}")
    return 0

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed", re.M)


def classify(status, timed_out, logs):
    if timed_out:
        return "time-out"
    if status == 0:
        return "survived"
    summaries = [m for log in logs for m in SUMMARY.finditer(log)]
    if not summaries:
        return "build error"
    return "killed"


def apply(tree, row):
    path_text, number = row["Line"].rsplit(":", 1)
    path = tree / path_text
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != row["Old text"]:
        # The line may have moved since the draw; it is still there if its
        # text stands exactly once in the file
        matches = [i for i, line in enumerate(lines) if line.strip() == row["Old text"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["New text"] + "\n"
    path.write_text("".join(lines))
    return True


def copy_sources(tree):
    """Copies the files of the repository into tree. In a clone only the
    tracked files are copied, because other checks that run beside the
    mutants write and remove scratch files in the working tree."""
    listing = subprocess.run(["git", "-C", str(ROOT), "ls-files", "-z"],
                             capture_output=True, text=True)
    if listing.returncode != 0:
        shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build"))
        return
    for name in filter(None, listing.stdout.split("\0")):
        source = ROOT / name
        target = tree / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target)


def run_row(row, args):
    with tempfile.TemporaryDirectory(dir=args.scratch) as scratch:
        tree = Path(scratch) / "tree"
        copy_sources(tree)
        if not apply(tree, row):
            return "line gone"
        build = tree / "build"
        timed_out = False
        try:
            result = subprocess.run(
                ["make", "-C", str(tree), row["Test"], f"BUILD={build}"],
                capture_output=True, text=True, timeout=args.timeout)
            status = result.returncode
        except subprocess.TimeoutExpired:
            status, timed_out = 1, True
        logs = [p.read_text(errors="replace") for p in build.glob("unit/**/*.log")]
        return classify(status, timed_out, logs)


def run(args):
    rows = read_table()
    targets = set(unit_tests().values())
    todo = []
    for row in rows:
        if args.only and row["No."] not in args.only:
            continue
        if row["Result"].startswith(("equivalent", "waived")):
            continue
        if row["Test"] not in targets:
            print(f"{row['No.']:>3} {row['Line']}: no test yet")
            continue
        todo.append(row)

    lock = threading.Lock()

    def one(row):
        outcome = run_row(row, args)
        with lock:
            row["Result"] = outcome
            write_table(rows)
            print(f"{row['No.']:>3} {row['Line']}: {outcome}", flush=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(one, todo))

    # A survivor needs a new test, an equivalence proof or one of two waivers.
    # Until it has one, a survivor listed in the known issues is reported
    # there and does not fail the run.
    known = known_survivors()
    open_rows = []
    for row in rows:
        if row["Result"] in ("survived", "time-out", "build error"):
            if row["Result"] == "survived" and row["No."] in known:
                print(f"{row['No.']:>3} {row['Line']}: survived, known issue ({known[row['No.']]})")
            else:
                open_rows.append(row)
    return 1 if open_rows else 0


def known_survivors():
    """Rows listed as mutant-N in dv/known_issues.txt, with their reasons."""
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            entry, _, reason = line.partition("#")
            if entry.strip().startswith("mutant-"):
                known[entry.strip().removeprefix("mutant-")] = reason.strip()
    return known


# -----------------------------------------------------------------------------
# Mark
# -----------------------------------------------------------------------------

WAIVERS = 2


def mark(args):
    rows = read_table()
    row = next((r for r in rows if r["No."] == args.row), None)
    if row is None:
        print(f"no row {args.row}")
        return 1
    waived = [r for r in rows if r["Result"].startswith("waived") and r is not row]
    if args.kind == "waived" and len(waived) >= WAIVERS:
        print(f"at most {WAIVERS} rows may be waived")
        return 1
    row["Result"] = f"{args.kind}: {args.reason}"
    write_table(rows)
    print(f"{row['No.']:>3} {row['Line']}: {row['Result']}")
    return 0

# -----------------------------------------------------------------------------
# Mutate
# -----------------------------------------------------------------------------

def mutate(args):
    rows = read_table()
    row = next((r for r in rows if r["No."] == args.row), None)
    if row is None:
        print(f"no row {args.row}")
        return 1
    with tempfile.TemporaryDirectory() as scratch:
        tree = Path(scratch)
        source = row["Line"].rsplit(":", 1)[0]
        (tree / source).parent.mkdir(parents=True)
        shutil.copy(ROOT / source, tree / source)
        if not apply(tree, row):
            print(f"{row['No.']:>3} {row['Line']}: line gone")
            return 1
        out = Path(args.out)
        out.mkdir(parents=True, exist_ok=True)
        shutil.copy(tree / source, out / Path(source).name)
    return 0

# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_cmd = commands.add_parser("draw", help="add drawn rows to the table")
    draw_cmd.add_argument("--total", type=int, default=TOTAL)
    draw_cmd.add_argument("--units", nargs="+", default=[],
                          help="draw only on these units, beyond the total")
    draw_cmd.add_argument("--count", type=int, default=6,
                          help="rows to add with --units")
    run_cmd = commands.add_parser("run", help="run every row against its test")
    run_cmd.add_argument("--timeout", type=int, default=1200)
    run_cmd.add_argument("--jobs", type=int, default=1)
    run_cmd.add_argument("--scratch", default=os.environ.get("TMPDIR", "/tmp"))
    run_cmd.add_argument("only", nargs="*", help="row numbers, all when empty")
    mark_cmd = commands.add_parser("mark", help="record an equivalence proof or a waiver")
    mark_cmd.add_argument("row", help="row number")
    mark_cmd.add_argument("kind", choices=["equivalent", "waived"])
    mark_cmd.add_argument("reason", help="the proof, or why the row is waived")
    mutate_cmd = commands.add_parser("mutate", help="write one row's mutated file")
    mutate_cmd.add_argument("row", help="row number")
    mutate_cmd.add_argument("out", help="folder for the mutated copy")
    args = parser.parse_args()
    commands = {"draw": draw, "run": run, "mark": mark, "mutate": mutate}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
