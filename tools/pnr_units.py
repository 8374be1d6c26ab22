#!/usr/bin/env python3

import argparse
import hashlib
import re
import sys
from pathlib import Path


def source_files(file_list):
    root = file_list.resolve().parent.parent
    files = []
    for line in file_list.read_text().splitlines():
        entry = re.sub(r"(//|#).*$", "", line).strip()
        if entry.endswith((".v", ".sv")):
            files.append(root / entry)
    return files


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def instantiated_modules(top_file, top, file_list):
    known = set()
    for path in source_files(file_list):
        known.update(re.findall(r"^\s*module\s+(\w+)", strip_comments(path.read_text()), flags=re.M))
    if top not in known:
        raise ValueError(f"module {top} not found in the files of {file_list}")

    body = re.search(rf"\bmodule\s+{top}\b(.*?)\bendmodule\b", strip_comments(top_file.read_text()), flags=re.S)
    if not body:
        raise ValueError(f"module {top} not found in {top_file}")

    # Module name, then a parameter list or an instance name
    found = set()
    for name, _ in re.findall(r"(?<![\w.$])(\w+)\s*(#|[A-Za-z_]\w*\s*[(\[])", body.group(1)):
        if name in known and name != top:
            found.add(name)
    if not found:
        raise ValueError(f"no unit instance found in {top}")
    return found


def check(args):
    try:
        instances = instantiated_modules(Path(args.top_file), args.top, Path(args.file_list))
    except (OSError, ValueError) as error:
        print(f"pnr: {error}")
        return 1
    listed = set(args.units)
    status = 0
    for unit in sorted(instances - listed):
        print(f"pnr: {args.top} instantiates {unit}, which is not in the layout list")
        status = 1
    for unit in sorted(listed - instances):
        print(f"pnr: {unit} is in the layout list but not instantiated in {args.top}")
        status = 1
    if len(args.units) != len(listed):
        print("pnr: the layout list names a unit twice")
        status = 1
    if status == 0:
        print(f"pnr: the layout list matches the {len(listed)} unit modules of {args.top}")
    return status


def tree_inputs(file_list, settings):
    """Digest of every file a layout reads from the tree, and the make settings."""
    root = Path(__file__).resolve().parent.parent
    files = source_files(file_list) + sorted((root / "rtl/include").glob("*"))
    files += [root / name for name in ("syn/crb_rdc.sdc", "syn/config.mk", "syn/pnr_corners.tcl",
                                       "tools/pnr_report.py")]
    lines = [f"{hashlib.sha256(path.read_bytes()).hexdigest()} {path.resolve().relative_to(root)}"
             for path in files]
    return "\n".join(lines + [f"settings {settings}"]) + "\n"


def inputs(args):
    print(tree_inputs(Path(args.file_list), args.settings), end="")
    return 0


def verdict(folder, expected):
    # A summary counts only for a run of this tree that it was written after.
    summary = folder / "summary.txt"
    recorded = folder / "inputs.txt"
    if summary.is_file():
        if not recorded.is_file():
            return "FAIL the run has no inputs.txt"
        if recorded.read_text() != expected:
            return "FAIL the run's RTL, SDC, config or settings differ from this tree's"
        log = folder / "flow.log"
        if not log.is_file() or summary.stat().st_mtime_ns < max(log.stat().st_mtime_ns,
                                                                  recorded.stat().st_mtime_ns):
            return "FAIL summary.txt is older than the run's flow.log"
        lines = summary.read_text(errors="replace").splitlines()
        if lines and lines[-1] == "PASS":
            return "PASS"
        failures = [line for line in lines if line.startswith("FAIL")]
        return failures[0] if failures else "FAIL summary.txt has no verdict"
    if (folder / "flow.log").is_file():
        return f"no summary (see {folder / 'flow.log'})"
    return "not run"


def table(args):
    work = Path(args.work)
    expected = tree_inputs(Path(args.file_list), args.settings)
    width = max(len(unit) for unit in args.units)
    passed = 0
    print("\npnr summary")
    for unit in args.units:
        result = verdict(work / unit, expected)
        passed += result == "PASS"
        print(f"{unit:<{width}}  {result}")
    print(f"pnr: {passed} of {len(args.units)} units pass")
    return 0 if passed == len(args.units) else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    check_parser = commands.add_parser("check")
    check_parser.add_argument("--top", required=True)
    check_parser.add_argument("--top-file", required=True)
    check_parser.add_argument("--file-list", required=True)
    check_parser.add_argument("units", nargs="+")

    inputs_parser = commands.add_parser("inputs")
    inputs_parser.add_argument("--file-list", required=True)
    inputs_parser.add_argument("--settings", default="")

    table_parser = commands.add_parser("table")
    table_parser.add_argument("--work", required=True)
    table_parser.add_argument("--file-list", required=True)
    table_parser.add_argument("--settings", default="")
    table_parser.add_argument("units", nargs="+")

    args = parser.parse_args()
    return {"check": check, "inputs": inputs, "table": table}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
