#!/usr/bin/env python3
# =============================================================================
# lockstep_ref.py : prefixed copy of the RTL at a reference commit
# =============================================================================
"""Exports rtl/ at a commit and renames its design units for one simulation.

Every module, package, interface and program of the copy, every macro that
the copy defines and every file that it includes takes the prefix, so the
copy elaborates beside the working tree. A file list of the copy is written
beside it. Macros defined only on the command line keep their names, so
both designs see the same build options.
"""

import argparse
import io
import pathlib
import re
import subprocess
import sys
import tarfile

UNIT = re.compile(r"^\s*(?:module|macromodule|package|interface|program)\s+"
                  r"(?:(?:automatic|static)\s+)?([A-Za-z_]\w*)", re.MULTILINE)
DEFINE = re.compile(r"`define\s+([A-Za-z_]\w*)")
INCLUDE = re.compile(r'`include\s+"([^"]+)"')
DIRECTIVE = re.compile(r"`(define|undef|ifdef|ifndef|elsif)(\s+)([A-Za-z_]\w*)")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh")


def export(root: pathlib.Path, ref: str, out: pathlib.Path) -> None:
    archive = subprocess.run(["git", "-C", str(root), "archive", "--format=tar", ref, "rtl"],
                             check=True, capture_output=True).stdout
    with tarfile.open(fileobj=io.BytesIO(archive)) as tar:
        tar.extractall(out, filter="data")


def rename(out: pathlib.Path, prefix: str) -> dict:
    sources = sorted(p for p in (out / "rtl").rglob("*") if p.suffix in SOURCE_SUFFIXES)
    texts = {path: path.read_text() for path in sources}

    units = set()
    macros = set()
    includes = set()
    for text in texts.values():
        code = COMMENT.sub("", text)
        units.update(UNIT.findall(code))
        macros.update(DEFINE.findall(code))
        includes.update(INCLUDE.findall(code))

    # Included files are renamed in place, so the copy can never pick up the
    # working tree's header through a shared include path
    header_names = {pathlib.PurePath(name).name for name in includes}
    macro_prefix = prefix.upper()
    unit_pattern = re.compile(r"\b(" + "|".join(sorted(units, key=len, reverse=True)) + r")\b")
    macro_pattern = (re.compile(r"`(" + "|".join(sorted(macros, key=len, reverse=True)) + r")\b")
                     if macros else None)

    def rename_directive(match):
        name = match.group(3)
        if name in macros:
            name = macro_prefix + name
        return f"`{match.group(1)}{match.group(2)}{name}"

    def rename_include(match):
        path = pathlib.PurePath(match.group(1))
        return f'`include "{path.with_name(prefix + path.name)}"'

    for path, text in texts.items():
        text = unit_pattern.sub(lambda m: prefix + m.group(1), text)
        text = DIRECTIVE.sub(rename_directive, text)
        if macro_pattern:
            text = macro_pattern.sub(lambda m: "`" + macro_prefix + m.group(1), text)
        text = INCLUDE.sub(rename_include, text)
        target = path
        if path.name in header_names:
            target = path.with_name(prefix + path.name)
            path.unlink()
        target.write_text(text)

    return {"units": len(units), "macros": len(macros), "headers": len(header_names)}


def file_list(out: pathlib.Path, name: str, prefix: str) -> list:
    lines = []
    for line in (out / "rtl" / name).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            lines.append("+incdir+" + str(out / line[len("+incdir+"):]))
        elif line.startswith("-f "):
            lines.extend(file_list(out, pathlib.PurePath(line[3:].strip()).name, prefix))
        elif line.startswith(("-G", "+define+")):
            # Sizes and options come from the working tree's build
            continue
        else:
            path = out / line
            if not path.exists():
                raise SystemExit(f"lockstep_ref: {line} of {name} is not in the export")
            lines.append(str(path))
    return lines


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ref", required=True, help="commit of the reference RTL")
    parser.add_argument("--out", required=True, type=pathlib.Path, help="folder of the copy")
    parser.add_argument("--prefix", default="ref_")
    parser.add_argument("--list", default="bpdc_src.f", help="file list of the reference")
    args = parser.parse_args()

    root = pathlib.Path(__file__).resolve().parents[2]
    out = args.out.resolve()
    (out / "ref.f").unlink(missing_ok=True)
    if (out / "rtl").exists():
        subprocess.run(["rm", "-rf", str(out / "rtl")], check=True)
    out.mkdir(parents=True, exist_ok=True)

    export(root, args.ref, out)
    counts = rename(out, args.prefix)
    lines = file_list(out, args.list, args.prefix)
    (out / "ref.f").write_text("\n".join(lines) + "\n")

    commit = subprocess.run(["git", "-C", str(root), "rev-parse", "--short", args.ref + "^{commit}"],
                            check=True, capture_output=True, text=True).stdout.strip()
    print(f"lockstep_ref: {commit} in {out}, {counts['units']} units, {counts['macros']} macros "
          f"and {counts['headers']} headers renamed with {args.prefix}, {len(lines)} list lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
