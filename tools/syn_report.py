#!/usr/bin/env python3
"""Summarize make synth: cell counts per unit and the worst setup path."""

import argparse
import re
import sys

UNITS = ["crb_sfe", "crb_eq", "crb_fdts", "crb_tr", "crb_vit", "crb_sync", "crb_frc", "crb_itp", "crb_regs",
         "crb_ram_sp", "crb_reset_sync"]
RAM_MACROS = ["fakeram7_256x256"]
TOP = "crb_rdc"


def fail(message):
    print(f"syn_report: {message}", file=sys.stderr)
    sys.exit(1)


def parse_stat(path):
    """Return {module: (local cells, local macros, {child: count})} from a Yosys stat report."""
    try:
        text = open(path).read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    modules = {}
    for match in re.finditer(r"^=== (.+?) ===\n(.*?)(?=^=== |\Z)", text, re.M | re.S):
        name, body = match.group(1), match.group(2)
        if name == "design hierarchy":
            continue
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
        if cells is None:
            cells = re.search(r"^\s+(\d+)\s+-?\s*cells$", body, re.M)
        local = int(cells.group(1)) if cells else 0
        children = {}
        submodules = re.search(r"^\s+(\d+)\s+-\s+submodules\n((?:\s+\d+\s+-\s{3}\S+\n)*)", body, re.M)
        if submodules:
            for line in submodules.group(2).splitlines():
                count, child = re.match(r"\s+(\d+)\s+-\s+(\S+)", line).groups()
                children[child] = int(count)
        if cells is None and not children:
            fail(f"no cell count for module {name} in {path}")
        macros = 0
        for macro in RAM_MACROS:
            for count in re.findall(r"^\s+(\d+)\s+\S+\s+" + re.escape(macro) + r"$", body, re.M):
                macros += int(count)
        modules[name] = (local, macros, children)
    if TOP not in modules:
        fail(f"no section for {TOP} in {path}")
    hierarchy = re.search(r"^=== design hierarchy ===\n.*?^\s+(\d+)\s+\S+\s+" + TOP + r"$", text, re.M | re.S)
    if hierarchy is None:
        fail(f"no design hierarchy total for {TOP} in {path}")
    return modules, int(hierarchy.group(1))


def subtree(modules, name, cache):
    """Cells and RAM macros under one module, counting each macro as one cell."""
    if name in cache:
        return cache[name]
    local, macros, children = modules[name]
    cells = local
    for child, count in children.items():
        if child in modules:
            child_cells, child_macros = subtree(modules, child, cache)
        else:
            fail(f"submodule {child} of {name} has no section")
        cells += count * child_cells
        macros += count * child_macros
    cache[name] = (cells, macros)
    return cells, macros


def parse_sta(path):
    try:
        text = open(path).read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    section = re.search(r"^CRB_STA_BEGIN\n(.*)^CRB_STA_END$", text, re.M | re.S)
    if section is None:
        fail(f"no timing section in {path}")
    body = section.group(1)
    path_max = re.search(
        r"^Startpoint: (.+?)\n(?:.*\n)*?^Endpoint: (.+?)\n(?:.*\n)*?^Path Type: max\n(?:.*\n)*?^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)",
        body,
        re.M,
    )
    if path_max is None:
        fail(f"no setup path in {path}")
    worst = re.search(r"^worst slack max (-?[\d.]+)$", body, re.M)
    if worst is None:
        fail(f"no worst setup slack in {path}")
    tns = re.search(r"^tns max (-?[\d.]+)$", body, re.M)
    if tns is None:
        fail(f"no total negative slack in {path}")
    if abs(float(worst.group(1)) - float(path_max.group(3))) > 0.1:
        fail("worst slack and the first reported path disagree")
    return path_max.group(1), path_max.group(2), float(worst.group(1)), float(tns.group(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="Yosys synth_stat.txt")
    parser.add_argument("sta", help="OpenSTA report from syn/sta.tcl")
    parser.add_argument("--allow-missing-units", action="store_true", help="only for partial designs")
    args = parser.parse_args()

    modules, hierarchy_total = parse_stat(args.stat)
    cache = {}
    total, total_macros = subtree(modules, TOP, cache)
    if total != hierarchy_total:
        fail(f"cell total {total} disagrees with the design hierarchy total {hierarchy_total}")

    print(f"{'instance':<24} {'module':<16} {'cells':>10} {'macros':>7}")
    top_local, _, top_children = modules[TOP]
    seen_units = set()
    for child, count in sorted(top_children.items()):
        cells, macros = subtree(modules, child, cache)
        base = child.split("$")[0]
        instance = child.split(".")[-1] if "$" in child else f"({count})"
        seen_units.add(base)
        print(f"{instance:<24} {base:<16} {count * cells:>10} {count * macros:>7}")
    print(f"{'(top glue)':<24} {TOP:<16} {top_local:>10} {'':>7}")
    print(f"{'total':<24} {'':<16} {total:>10} {total_macros:>7}")

    missing = [unit for unit in UNITS if unit not in seen_units]
    if missing:
        message = "units not found at the top level: " + " ".join(missing)
        if not args.allow_missing_units:
            fail(message)
        print(f"note: {message}")

    start, end, worst, tns = parse_sta(args.sta)
    state = "met" if worst >= 0 else "VIOLATED"
    print(f"worst setup slack {worst:.1f} ps ({state}), total negative slack {tns:.1f} ps")
    print(f"  startpoint {start}")
    print(f"  endpoint   {end}")
    if worst < 0 or tns < 0:
        fail(f"setup violated: worst slack {worst:.1f} ps, total negative slack {tns:.1f} ps")


if __name__ == "__main__":
    main()
