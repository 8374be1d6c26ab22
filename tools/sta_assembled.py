#!/usr/bin/env python3
"""Assemble the routed unit netlists into the synthesized top and check its timing reports."""

import argparse
import json
import os
import re
import sys

TOP = "crb_rdc"
UNITS = [
    "crb_reset_sync",
    "crb_regs",
    "crb_frc",
    "crb_itp",
    "crb_sfe",
    "crb_eq",
    "crb_fdts",
    "crb_tr",
    "crb_vit",
    "crb_sync",
    "crb_ram_sp",
]
CORNERS = ["WC", "BC"]
DELAYS = ["max", "min"]

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);")


def fail(message):
    print(f"sta_assembled: {message}", file=sys.stderr)
    sys.exit(1)


def plain(name):
    return name[1:] if name.startswith("\\") else name


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else "\\" + name + " "


def scan_modules(path):
    """Return {module: (first line, last line)} with line numbers from 0."""
    modules = {}
    current = None
    with open(path) as netlist:
        for number, line in enumerate(netlist):
            match = MODULE_RE.match(line)
            if match:
                if current is not None:
                    fail(f"{path}:{number + 1}: module inside module {current[0]}")
                current = (plain(match.group(1)), number)
            elif line.strip() == "endmodule":
                if current is None:
                    fail(f"{path}:{number + 1}: endmodule outside a module")
                modules[current[0]] = (current[1], number)
                current = None
    if current is not None:
        fail(f"{path}: module {current[0]} has no endmodule")
    return modules


def module_text(path, span):
    with open(path) as netlist:
        return [line for number, line in enumerate(netlist) if span[0] <= number <= span[1]]


def module_ports(lines):
    """Port widths of one module, from its declarations."""
    ports = {}
    statement = ""
    for line in lines:
        statement += re.sub(r"\(\*.*?\*\)", "", line).strip() + " "
        if not statement.rstrip().endswith(";"):
            continue
        match = PORT_RE.match(statement)
        statement = ""
        if match is None:
            continue
        width = 1 if match.group(2) is None else abs(int(match.group(2)) - int(match.group(3))) + 1
        for name in match.group(4).split(","):
            ports[plain(name.strip())] = (match.group(1), width)
    return ports


def top_units(path, span):
    """Map each unit to (instance, module) from the instances of the top module."""
    units = {}
    for line in module_text(path, span):
        match = INSTANCE_RE.match(line)
        if match is None or match.group(1) in ("module", "input", "output", "inout", "wire", "assign"):
            continue
        module, instance = plain(match.group(1)), plain(match.group(2))
        base = module.split("$")[0]
        if base in UNITS:
            if base in units:
                fail(f"unit {base} is instantiated twice in {TOP}")
            units[base] = (instance, module)
    return units


def build_netlist(args):
    if not os.path.isfile(args.synth):
        fail(f"synthesized netlist {args.synth} not found")
    modules = scan_modules(args.synth)
    if TOP not in modules:
        fail(f"no module {TOP} in {args.synth}")
    units = top_units(args.synth, modules[TOP])
    missing = [unit for unit in UNITS if unit not in units]
    if missing:
        fail(f"units not instantiated in {TOP}: {' '.join(missing)}")

    # ROUTED UNITS
    routed = {}
    for unit in args.routed_units.split():
        if unit not in UNITS:
            fail(f"{unit} is not a unit of {TOP}")
        results = os.path.join(args.pnr_work, unit, "results", "asap7", unit, "base")
        netlist = os.path.join(results, "6_final.v")
        spef = os.path.join(results, "6_final.spef")
        if not os.path.isfile(netlist):
            continue
        if not os.path.isfile(spef):
            fail(f"{netlist} has no extracted parasitics beside it ({spef})")
        layout_modules = scan_modules(netlist)
        if list(layout_modules) != [unit]:
            fail(f"{netlist} holds modules {' '.join(layout_modules)}, not {unit} alone")
        layout_lines = module_text(netlist, layout_modules[unit])
        synth_ports = module_ports(module_text(args.synth, modules[units[unit][1]]))
        layout_ports = module_ports(layout_lines)
        if not synth_ports or not layout_ports:
            fail(f"no port declarations read for {unit}")
        if synth_ports != layout_ports:
            differ = sorted(set(synth_ports.items()) ^ set(layout_ports.items()))
            fail(f"ports of {netlist} differ from the synthesized {unit}: {differ[:6]}")
        routed[unit] = (netlist, spef, layout_lines)

    # ASSEMBLED NETLIST
    replaced = {units[unit][1]: modules[units[unit][1]] for unit in routed}
    with open(args.synth) as source, open(args.out_netlist, "w") as out:
        skip_to = -1
        for number, line in enumerate(source):
            if number <= skip_to:
                continue
            match = MODULE_RE.match(line)
            if match and plain(match.group(1)) in replaced:
                skip_to = replaced[plain(match.group(1))][1]
                continue
            out.write(line)
        for unit, (netlist, _, layout_lines) in routed.items():
            out.write(f"\n// {unit} from {netlist}\n")
            header = MODULE_RE.sub(lambda m: m.group(0).replace(m.group(1), escaped(units[unit][1]), 1), layout_lines[0], count=1)
            out.write(header)
            out.writelines(layout_lines[1:])

    # UNIT LIST
    with open(args.out_units, "w") as out:
        for unit in UNITS:
            instance = units[unit][0]
            if unit in routed:
                out.write(f"{instance} {unit} routed {routed[unit][1]}\n")
            else:
                out.write(f"{instance} {unit} synthesized -\n")

    print(f"{'instance':<16} {'unit':<16} source")
    for unit in UNITS:
        instance = units[unit][0]
        if unit in routed:
            source = f"routed {routed[unit][0]} with {os.path.basename(routed[unit][1])}"
        else:
            source = f"synthesized {args.synth}, unplaced, ideal clock"
        print(f"{instance:<16} {unit:<16} {source}")


def read_units(path):
    units = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for line in lines:
        fields = line.split()
        if len(fields) != 4 or fields[2] not in ("routed", "synthesized"):
            fail(f"{path}: cannot parse '{line}'")
        units[fields[0]] = (fields[1], fields[2])
    return units


def unit_of(pin, units):
    head = pin.split("/")[0]
    if "/" not in pin:
        return "port"
    return units[head][0] if head in units else TOP


def read_checks(path, units):
    """Paths of one JSON report as (slack, startpoint, endpoint, units crossed)."""
    try:
        text = open(path).read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    try:
        checks = json.loads(text)["checks"]
    except (ValueError, KeyError, TypeError) as error:
        fail(f"cannot parse {path}: {error}")
    paths = []
    for check in checks:
        try:
            slack = float(check["slack"]) * 1e12
            start = check["startpoint"]
            end = check["endpoint"]
            pins = [start] + [point["pin"] for point in check["source_path"]] + [end]
            ports = [pin for point in check["source_path"] for pin in point.get("hier_pins", [])]
        except (KeyError, TypeError, ValueError) as error:
            fail(f"{path}: path without {error}")
        crossed = []
        for pin in pins:
            unit = unit_of(pin, units)
            if not crossed or crossed[-1] != unit:
                crossed.append(unit)

        # A unit output wired back to its own input crosses its boundary too.
        if len(crossed) == 1 and any(pin.count("/") == 1 and pin.split("/")[0] in units for pin in ports):
            crossed *= 2
        paths.append((slack, start, end, crossed, check.get("path_group", "")))
    return paths


def read_unconstrained(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    lines = [line for line in lines if line.strip()]
    if not lines:
        return 0, []
    match = re.fullmatch(r"Warning: There (?:is|are) (\d+) unconstrained endpoints?\.", lines[0])
    if match is None:
        fail(f"{path}: cannot parse '{lines[0]}'")
    count = int(match.group(1))
    names = [line.strip() for line in lines[1:]]
    if len(names) != count:
        fail(f"{path}: {count} unconstrained endpoints announced, {len(names)} listed")
    return count, names


def check_log(path):
    """Fail on any error, or on a warning after the libraries are read."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for marker in ("CRB_LIBRARIES_READ", "CRB_STA_DONE"):
        if marker not in lines:
            fail(f"{path}: the timing script did not reach {marker}")
    design = lines.index("CRB_LIBRARIES_READ")
    errors = [line for line in lines if re.match(r"\s*Error\b", line)]
    warnings = [line for line in lines[design:] if re.match(r"\s*Warning\b", line)]
    if errors or warnings:
        first = (errors + warnings)[0]
        fail(f"{path}: {len(errors)} errors and {len(warnings)} warnings on the design, first: {first}")
    return sum(1 for line in lines[:design] if re.match(r"\s*Warning\b", line))


def read_index(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    runs = []
    for line in lines:
        fields = line.split()
        if len(fields) != 3 or fields[1] not in CORNERS or fields[2] not in DELAYS:
            fail(f"{path}: cannot parse '{line}'")
        try:
            float(fields[0])
        except ValueError:
            fail(f"{path}: cannot parse '{line}'")
        runs.append(tuple(fields))
    for corner in CORNERS:
        for delay in DELAYS:
            if not any(run[1:] == (corner, delay) for run in runs):
                fail(f"{path}: no {delay} run at {corner}")
    return runs


def report(args):
    library_warnings = check_log(args.log)
    units = read_units(args.units)
    runs = read_index(os.path.join(args.dir, "index.txt"))
    routed = [instance for instance, unit in units.items() if unit[1] == "routed"]

    # SLACK
    negative = []
    worst = {}
    crossing = {}
    per_unit = {}
    print(f"{'corner':<7}{'check':<7}{'latency':>8}{'worst':>10}{'boundary':>10}")
    for latency, corner, delay in runs:
        check = "setup" if delay == "max" else "hold"
        name = f"{latency}_{corner}_{delay}.json"
        overall = read_checks(os.path.join(args.dir, "worst_" + name), units)
        through = read_checks(os.path.join(args.dir, "boundary_" + name), units)
        if not overall:
            fail(f"no {check} path at {corner} with the ideal latency {latency}")
        boundary = [path for path in through if len(path[3]) > 1]
        if not boundary or len(boundary) != len(through):
            fail(f"{len(through) - len(boundary)} of the {check} paths through unit ports at {corner} cross no boundary")
        for instance in routed:
            unit_paths = read_checks(os.path.join(args.dir, f"unit_{instance}_{name}"), units)
            if not unit_paths:
                fail(f"no {check} path through the ports of {instance} at {corner}")
            key = (instance, corner, check)
            per_unit[key] = min(per_unit.get(key, min(unit_paths)), min(unit_paths))
            boundary.extend(unit_paths)
        least = min(overall)
        worst[(corner, check)] = min(worst.get((corner, check), least), least)
        crossing.setdefault((corner, check), []).extend((path[0], latency) + path[1:] for path in boundary)
        negative.extend((path[0], latency, corner, check) + path[1:3] for path in overall + boundary if path[0] < 0)
        print(f"{corner:<7}{check:<7}{latency:>8}{least[0]:>10.1f}{min(boundary)[0]:>10.1f}")

    if routed:
        print("worst path through the ports of each routed unit:")
        print(f"  {'instance':<14}" + "".join(f"{corner + ' ' + check:>11}" for corner in CORNERS for check in ("setup", "hold")))
        for instance in routed:
            slacks = "".join(f"{per_unit[(instance, corner, check)][0]:>11.1f}" for corner in CORNERS for check in ("setup", "hold"))
            print(f"  {instance:<14}{slacks}")

    for corner in CORNERS:
        for check in ("setup", "hold"):
            print(f"worst boundary paths, {corner} {check} (slack, ideal latency, units crossed, from, to):")
            shown = set()
            for slack, latency, start, end, crossed, _ in sorted(crossing[(corner, check)]):
                if (start, end) in shown:
                    continue
                shown.add((start, end))
                print(f"  {slack:9.1f} {latency:>6}  {' > '.join(crossed)}")
                print(f"  {'':>16}{start} to {end}")
                if len(shown) == args.show:
                    break

    count, names = read_unconstrained(os.path.join(args.dir, "unconstrained.rpt"))
    print(f"unconstrained endpoints: {count}")
    for name in names[: args.show]:
        print(f"  {name}")
    print(f"library warnings: {library_warnings} (from the PDK's Liberty files, not checked)")

    parts = [f"{corner} {check} {worst[(corner, check)][0]:+.1f} ps" for corner in CORNERS for check in ("setup", "hold")]
    state = "FAIL" if negative else "pass"
    print(f"sta-assembled {state}: {', '.join(parts)}, {len(routed)} of {len(units)} units routed, {count} unconstrained endpoints")
    if negative:
        slack, latency, corner, check, start, end = min(negative)
        fail(f"negative {check} slack {slack:.1f} ps at {corner} (ideal latency {latency}) from {start} to {end}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    netlist = commands.add_parser("netlist", help="write the assembled netlist and its unit list")
    netlist.add_argument("--synth", required=True, help="hierarchical netlist of make synth")
    netlist.add_argument("--pnr-work", required=True, help="folder with one layout run per unit")
    netlist.add_argument("--routed-units", required=True, help="units laid out at full size")
    netlist.add_argument("--out-netlist", required=True)
    netlist.add_argument("--out-units", required=True)
    checks = commands.add_parser("report", help="summarize the timing reports and fail on a miss")
    checks.add_argument("--dir", required=True, help="folder of the JSON reports")
    checks.add_argument("--units", required=True, help="unit list written by the netlist step")
    checks.add_argument("--log", required=True, help="log of the timing run")
    checks.add_argument("--show", type=int, default=5, help="paths and endpoints listed per check")
    args = parser.parse_args()
    if args.command == "netlist":
        build_netlist(args)
    else:
        report(args)


if __name__ == "__main__":
    main()
