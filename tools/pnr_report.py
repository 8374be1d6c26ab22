#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
GROUPS = ("clk", "asynchronous")


def fail(message):
    print(f"FAIL {message}")
    return 1


def read(path):
    if not path.is_file():
        raise FileNotFoundError(f"missing report {path}")
    return path.read_text(errors="replace")


def corner_slacks(text):
    """Worst slack per (corner, delay, group) from the per-corner report."""
    slacks = {}
    corner = delay = group = None
    for line in text.splitlines():
        heading = re.match(r"CRB_CORNER (\S+) (max|min)$", line)
        if heading:
            corner, delay = heading.groups()
            group = None
            continue
        title = re.match(r"(max|min)_delay/(setup|hold) group (\S+)$", line)
        if title:
            if corner is None or title.group(1) != delay:
                raise ValueError(f"unexpected line: {line}")
            group = title.group(3)
            continue
        slack = re.match(r"\S.*\s(-?\d+\.\d+) \((MET|VIOLATED)\)$", line)
        if slack and group is not None:
            if (corner, delay, group) in slacks:
                raise ValueError(f"second endpoint for {group} at {corner} {delay}")
            slacks[(corner, delay, group)] = float(slack.group(1))
            group = None
    return slacks


def clock_latency(text):
    """Earliest and latest clock arrival per corner over both edges."""
    latency = {}
    corner = None
    for line in text.splitlines():
        heading = re.match(r"CRB_LATENCY (\S+)$", line)
        if heading:
            corner = heading.group(1)
            continue
        total = re.match(r"\s*(-?\d+\.\d+)\s+(-?\d+\.\d+) latency$", line)
        if total and corner is not None:
            low, high = float(total.group(1)), float(total.group(2))
            old = latency.get(corner, (low, high))
            latency[corner] = (min(old[0], low), max(old[1], high))
    return latency


def clocked_cells(netlist):
    """Counts of clocked cells and of flops with an asynchronous reset in the final netlist."""
    cells = re.findall(r"^\s*(\w+)\s+[\\\w]", netlist, flags=re.M)
    clocked = sum(1 for cell in cells if re.match(r"(DFF|DHL|DLL|SDF|ICG|fakeram)", cell))
    reset = sum(1 for cell in cells if cell.startswith("DFFASR"))
    return clocked, reset


def unrouted_nets(def_text):
    """Signal nets with two or more connections and no routed wire in the final DEF."""
    nets = re.search(r"^NETS \d+ ;\n(.*?)^END NETS", def_text, flags=re.M | re.S)
    if not nets:
        raise ValueError("final DEF has no NETS section")
    missing = []
    checked = 0
    for net in re.split(r"^\s*- ", nets.group(1), flags=re.M)[1:]:
        name = net.split()[0]
        connections = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+")[0]))
        if connections >= 2:
            checked += 1
            if "+ ROUTED" not in net:
                missing.append(name)
    if checked == 0:
        raise ValueError("final DEF has no signal nets")
    return missing, checked


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py UNIT FLOW_DIR")
        return 2
    unit, flow = sys.argv[1], Path(sys.argv[2])
    reports = flow / "reports/asap7" / unit / "base"
    logs = flow / "logs/asap7" / unit / "base"
    results = flow / "results/asap7" / unit / "base"
    status = 0

    try:
        finish = json.loads(read(logs / "6_report.json"))
        route = json.loads(read(logs / "5_2_route.json"))
        route_log = read(logs / "5_2_route.log")
        read(reports / "5_route_drc.rpt")
        slacks = corner_slacks(read(reports / "6_finish_corners.rpt"))
        latency = clock_latency(read(reports / "6_finish_latency.rpt"))
        unrouted, nets = unrouted_nets(read(results / "6_final.def"))
        clocked, reset = clocked_cells(read(results / "6_final.v"))
        synth_cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", read(reports / "synth_stat.txt"), flags=re.M)
    except (OSError, ValueError) as error:
        return fail(str(error))

    if not synth_cells:
        return fail("synth_stat.txt has no cell count")

    # ROUTING
    violations = re.findall(r"Number of violations = (\d+)", route_log)
    drc_metric = route.get("detailedroute__route__drc_errors")
    if not violations or drc_metric is None:
        return fail("router violation count not found")
    drc = int(violations[-1])
    if drc != int(drc_metric):
        status |= fail(f"router log gives {drc} violations, metric gives {drc_metric}")
    if drc:
        status |= fail(f"{drc} router DRC violations (5_route_drc.rpt)")
    if unrouted:
        status |= fail(f"{len(unrouted)} nets not routed, first {unrouted[0]}")

    # TIMING
    # A unit without flops has no clock tree, and one without reset flops
    # has no recovery or removal check, so those figures are not expected.
    groups = GROUPS if reset else ("clk",)
    for corner in CORNERS:
        for delay in ("max", "min"):
            for group in groups:
                key = (corner, delay, group)
                if key not in slacks:
                    status |= fail(f"no {group} {delay} path reported at {corner}")
                elif slacks[key] < 0:
                    check = {("max", "clk"): "setup", ("min", "clk"): "hold",
                             ("max", "asynchronous"): "recovery",
                             ("min", "asynchronous"): "removal"}[(delay, group)]
                    status |= fail(f"{check} slack {slacks[key]:.2f} ps at {corner}")
            if not reset:
                for delay in ("max", "min"):
                    if (corner, delay, "asynchronous") in slacks:
                        status |= fail(f"asynchronous path reported at {corner} without reset flops")

    for corner in CORNERS:
        if clocked and corner not in latency:
            status |= fail(f"no clock latency reported at {corner}")

    # SUMMARY
    def figure(key):
        value = finish.get(key)
        if value is None:
            raise KeyError(key)
        return value

    try:
        cells = figure("finish__design__instance__count__stdcell")
        macros = figure("finish__design__instance__count__macros")
        die = figure("finish__design__die__area")
    except KeyError as error:
        return fail(f"6_report.json has no {error}")
    print(f"unit {unit}")
    print(f"synth_cells {synth_cells.group(1)} placed_cells {cells} macros {macros} die_area_um2 {die}")
    print(f"clocked_cells {clocked} reset_flops {reset}")
    for corner in CORNERS:
        row = " ".join(f"{check} {slacks.get((corner, delay, group), float('nan')):.2f}"
                       for check, delay, group in (("setup", "max", "clk"), ("hold", "min", "clk"),
                                                   ("recovery", "max", "asynchronous"),
                                                   ("removal", "min", "asynchronous")))
        print(f"{corner} {row}")
    for corner in CORNERS:
        if corner in latency:
            print(f"{corner} clock_latency {latency[corner][0]:.2f} {latency[corner][1]:.2f}")
    print(f"drc {drc} unrouted {len(unrouted)} of {nets} nets")
    print("PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
