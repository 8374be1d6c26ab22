#!/usr/bin/env python3

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = ("max", "min")
CLOCK_PORT = "clk"
CLOCK_PERIOD = 3125.0  # ps, 320 MHz
REPO = Path(__file__).resolve().parent.parent
SDC = REPO / "syn/crb_rdc.sdc"
CHECK_NAMES = {("max", "clk"): "setup", ("min", "clk"): "hold",
               ("max", "asynchronous"): "recovery", ("min", "asynchronous"): "removal"}


def fail(message):
    print(f"FAIL {message}")
    return 1


def read(path):
    if not path.is_file():
        raise FileNotFoundError(f"missing report {path}")
    return path.read_text(errors="replace")


def tcl_words(line):
    """Split one line of a Tcl list whose words are plain or in braces."""
    return [braced if braced or plain == "" else plain
            for braced, plain in re.findall(r"\{([^{}]*)\}|(\S+)", line)]


def hook_report(path, unit):
    """Text of a report from the flow hook, checked for its design and its end."""
    text = read(path)
    lines = text.splitlines()
    if not lines or lines[0] != f"CRB_DESIGN {unit}":
        raise ValueError(f"{path.name} is not a report of {unit}")
    if "CRB_END" not in (line.strip() for line in lines[-3:]):
        raise ValueError(f"{path.name} was cut short (no CRB_END)")
    return text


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
        if line.startswith("Startpoint:"):
            group = None
        if group is None or not re.search(r"\((MET|VIOLATED)\)$", line):
            continue
        slack = re.match(r"\S.*\s(-?\d+(?:\.\d+)?) \((MET|VIOLATED)\)$", line)
        if not slack:
            raise ValueError(f"unparsed slack line: {line}")
        if (corner, delay, group) in slacks:
            raise ValueError(f"second endpoint for {group} at {corner} {delay}")
        value = float(slack.group(1))
        violated = slack.group(2) == "VIOLATED"
        slacks[(corner, delay, group)] = (value, violated)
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
    """Counts of clocked cells and of flops with an asynchronous set or reset in the final netlist."""
    cells = re.findall(r"^\s*(\w+)\s+[\\\w]", netlist, flags=re.M)
    clocked = sum(1 for cell in cells if re.match(r"(DFF|DHL|DLL|SDF|ICG|ASYNC_DFF|fakeram)", cell))
    reset = sum(1 for cell in cells if re.match(r"(DFFASR|ASYNC_DFF)", cell))
    return clocked, reset


def netlist_ports(netlist, unit):
    """Bit names of the signal ports of the unit's module in the final netlist."""
    module = re.search(rf"^\s*module\s+\\?{re.escape(unit)}\s*\((.*?)^\s*endmodule", netlist, flags=re.M | re.S)
    if not module:
        raise ValueError(f"final netlist has no module {unit}")
    ports = set()
    declarations = re.findall(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);",
                              module.group(1), flags=re.M)
    for _, high, low, names in declarations:
        for name in names.split(","):
            name = name.strip().lstrip("\\").strip()
            if high:
                step = 1 if int(low) <= int(high) else -1
                ports.update(f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step))
            else:
                ports.add(name)
    if not ports:
        raise ValueError(f"final netlist declares no ports of {unit}")
    return ports


def timed_constraints(text):
    """Clocks, port delays and exceptions from the hook's replay of the timed SDC."""
    clocks, ports, exceptions = [], {}, []
    port_count = exception_count = None
    for line in text.splitlines():
        words = tcl_words(line)
        if not words:
            continue
        if words[0] == "CRB_CLOCK":
            name, period, waveform, sources, generated, virtual = words[1:7]
            clocks.append({"name": name, "period": float(period),
                           "waveform": [float(edge) for edge in waveform.split()],
                           "sources": sources.split(), "generated": generated, "virtual": virtual})
        elif words[0] == "CRB_PORT":
            name, direction, kind = words[1:4]
            delays = {}
            fields = words[4:]
            if len(fields) != 16:
                raise ValueError(f"unparsed port line: {line}")
            for index in range(0, 16, 4):
                bound_edge, value, clock, _ = fields[index:index + 4]
                delays[bound_edge] = (None if value == "none" else float(value), clock)
            ports.setdefault(name, {"direction": direction, "kinds": {}})["kinds"][kind] = delays
        elif words[0] in ("CRB_EXCEPTION", "CRB_PIN_DELAY"):
            exceptions.append(" ".join(words[1:]))
        elif words[0] == "CRB_PORT_COUNT":
            port_count = int(words[1])
        elif words[0] == "CRB_EXCEPTION_COUNT":
            exception_count = int(words[1])
    if port_count is None or exception_count is None:
        raise ValueError("constraint report has no port or exception count")
    if port_count != len(ports) or exception_count != len(exceptions):
        raise ValueError("constraint report counts disagree with its lines")
    return clocks, ports, exceptions


def port_faults(ports, expected):
    """Ports of the netlist without a minimum and a maximum delay on both edges, against clk."""
    faults = {}
    for name in sorted(expected - set(ports)):
        faults.setdefault(name, "has no delay reported")
    for name in sorted(set(ports) - expected):
        faults.setdefault(name, "is not a port of the final netlist")
    for name, port in sorted(ports.items()):
        kinds = {"input": ["input"], "output": ["output"], "inout": ["input", "output"]}.get(port["direction"])
        if kinds is None:
            faults.setdefault(name, f"has direction {port['direction']}")
            continue
        for kind in kinds:
            delays = port["kinds"].get(kind)
            if delays is None:
                faults.setdefault(name, f"has no {kind} delay")
                continue
            for edge in ("rise", "fall"):
                low, low_clock = delays[f"min/{edge}"]
                high, high_clock = delays[f"max/{edge}"]
                if low is None or high is None:
                    missing = " and ".join(bound for bound, value in (("min", low), ("max", high)) if value is None)
                    faults.setdefault(name, f"has no {kind} -{missing} delay ({edge})")
                elif low_clock != CLOCK_PORT or high_clock != CLOCK_PORT:
                    faults.setdefault(name, f"has an {kind} delay not on clock {CLOCK_PORT}")
                elif low >= high:
                    faults.setdefault(name, f"has an {kind} delay with min {low} not below max {high}")
    return faults


def setup_checks(text):
    """Result of check_setup, its unconstrained endpoint count and the parasitic annotation counts."""
    verdict = re.search(r"^CRB_CHECK_SETUP (\d+)$", text, flags=re.M)
    if not verdict:
        raise ValueError("setup report has no check_setup result")
    warnings = re.findall(r"^Warning: (.*)$", text, flags=re.M)
    unconstrained = 0
    for warning in warnings:
        count = re.match(r"There (?:is|are) (\d+) unconstrained endpoints?\.", warning)
        if count:
            unconstrained += int(count.group(1))
    annotation = {}
    for kind in ("unannotated", "partially unannotated"):
        found = re.search(rf"^Found (\d+) {kind} drivers?\.\n((?: +\S+\n)*)", text, flags=re.M)
        if not found:
            raise ValueError(f"setup report has no count of {kind} drivers")
        # Drivers are indented by one space and their missing loads by two.
        drivers = [line.strip().replace("\\", "") for line in found.group(2).splitlines()
                   if not line.startswith("  ")]
        if len(drivers) != int(found.group(1)):
            raise ValueError(f"setup report lists {len(drivers)} {kind} drivers of {found.group(1)}")
        annotation[kind] = drivers
    return verdict.group(1) == "1", warnings, unconstrained, annotation


def unrouted_nets(def_text):
    """Signal nets with two or more connections and no routed wire in the final DEF, and their pins."""
    nets = re.search(r"^NETS (\d+) ;\n(.*?)^END NETS", def_text, flags=re.M | re.S)
    if not nets:
        raise ValueError("final DEF has no NETS section")
    missing = []
    pins = set()
    checked = 0
    entries = re.split(r"^\s*- ", nets.group(2), flags=re.M)[1:]
    if len(entries) != int(nets.group(1)):
        raise ValueError(f"final DEF lists {len(entries)} nets of {nets.group(1)}")
    for net in entries:
        name = net.split()[0]
        connections = re.findall(r"\(\s*(\S+)\s+(\S+)\s*\)", net.split("+")[0])
        if len(connections) >= 2:
            checked += 1
            pins.update(pin if owner == "PIN" else f"{owner}/{pin}".replace("\\", "")
                        for owner, pin in connections)
            if "+ ROUTED" not in net:
                missing.append(name)
    if checked == 0:
        raise ValueError("final DEF has no signal nets")
    return missing, checked, pins


def stale_files(stages):
    """Files older than a file of an earlier stage of the same run."""
    stale = []
    newest = None
    for stage in stages:
        times = {path: path.stat().st_mtime_ns for path in stage}
        if newest is not None:
            stale += [f"{path.name} is older than {newest[0].name}"
                      for path, time in times.items() if time < newest[1]]
        latest = max(times.items(), key=lambda item: item[1])
        if newest is None or latest[1] > newest[1]:
            newest = latest
    return stale


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py UNIT FLOW_DIR")
        return 2
    unit, flow = sys.argv[1], Path(sys.argv[2])
    reports = flow / "reports/asap7" / unit / "base"
    logs = flow / "logs/asap7" / unit / "base"
    results = flow / "results/asap7" / unit / "base"
    status = 0

    # RUN FILES
    # Every report must come from the run of the current synthesis result,
    # because the flow's make keeps the reports of a stage it does not rerun.
    # The SDC is copied at synthesis and is no make dependency, so a run on
    # an older SDC is caught by content.
    paths = {
        "synth": results / "1_synth.odb",
        "sdc": results / "1_2_yosys.sdc",
        "route_log": logs / "5_2_route.log",
        "route_json": logs / "5_2_route.json",
        "drc": reports / "5_route_drc.rpt",
        "def": results / "6_final.def",
        "netlist": results / "6_final.v",
        "corners": reports / "6_finish_corners.rpt",
        "latency": reports / "6_finish_latency.rpt",
        "constraints": reports / "6_finish_constraints.rpt",
        "setup": reports / "6_finish_setup.rpt",
        "finish": logs / "6_report.json",
    }
    missing = [path for path in paths.values() if not path.is_file()]
    if missing:
        return fail(f"missing report {missing[0]}")
    try:
        if read(paths["sdc"]) != read(SDC):
            return fail(f"the run's SDC differs from {SDC}; remove {flow} and run the layout again")
        stale = stale_files([[paths["synth"]],
                             [paths["route_log"], paths["route_json"], paths["drc"]],
                             [paths["def"], paths["netlist"]],
                             [paths["corners"], paths["latency"], paths["constraints"], paths["setup"],
                              paths["finish"]]])
        if stale:
            return fail(f"stale report: {stale[0]}; remove {flow} and run the layout again")

        finish = json.loads(read(paths["finish"]))
        route = json.loads(read(paths["route_json"]))
        route_log = read(paths["route_log"])
        drc_report = read(paths["drc"])
        slacks = corner_slacks(hook_report(paths["corners"], unit))
        corner_text = read(paths["corners"])
        latency = clock_latency(hook_report(paths["latency"], unit))
        clocks, ports, exceptions = timed_constraints(hook_report(paths["constraints"], unit))
        setup_clean, setup_warnings, unconstrained, annotation = setup_checks(hook_report(paths["setup"], unit))
        def_text = read(paths["def"])
        unrouted, nets, connected_pins = unrouted_nets(def_text)
        netlist = read(paths["netlist"])
        clocked, reset = clocked_cells(netlist)
        all_ports = netlist_ports(netlist, unit)
        expected_ports = all_ports - {CLOCK_PORT}
        synth_cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", read(reports / "synth_stat.txt"), flags=re.M)
    except (OSError, ValueError) as error:
        return fail(str(error))

    if not synth_cells:
        return fail("synth_stat.txt has no cell count")
    design = re.search(r"^DESIGN (\S+) ;", def_text, flags=re.M)
    if not design or design.group(1) != unit:
        status |= fail(f"final DEF is not of {unit}")

    # ROUTING
    violations = re.findall(r"Number of violations = (\d+)", route_log)
    drc_metric = route.get("detailedroute__route__drc_errors")
    if not violations or drc_metric is None:
        return fail("router violation count not found")
    drc = int(violations[-1])
    drc_entries = len(re.findall(r"^\s*violation type:", drc_report, flags=re.M))
    if drc != int(drc_metric) or drc != drc_entries:
        status |= fail(f"router log gives {drc} violations, metric {drc_metric}, 5_route_drc.rpt {drc_entries}")
    if max(drc, int(drc_metric), drc_entries):
        status |= fail(f"{max(drc, int(drc_metric), drc_entries)} router DRC violations (5_route_drc.rpt)")
    if unrouted:
        status |= fail(f"{len(unrouted)} nets not routed, first {unrouted[0]}")
    # CTS leaves dummy clock loads whose outputs drive no net, so only a
    # driver on a net of two or more pins must have extracted parasitics.
    bare = [driver for driver in annotation["unannotated"] if driver in connected_pins]
    unloaded = len(annotation["unannotated"]) - len(bare)
    if bare:
        status |= fail(f"{len(bare)} drivers without extracted parasitics, first {bare[0]}")
    if annotation["partially unannotated"]:
        status |= fail(f"{len(annotation['partially unannotated'])} drivers whose extracted net misses a load, "
                       f"first {annotation['partially unannotated'][0]}")

    # CONSTRAINTS
    # A unit without a clock port (the combinational FDTS parts) gets the
    # SDC's clock as a virtual clock, which times its ports alone.
    if CLOCK_PORT in all_ports:
        clock_source = ([CLOCK_PORT], "0")
    else:
        clock_source = ([], "1")
    if len(clocks) != 1:
        status |= fail(f"{len(clocks)} clocks timed, expected {CLOCK_PORT} alone")
    for clock in clocks:
        if (clock["name"] != CLOCK_PORT or (clock["sources"], clock["virtual"]) != clock_source
                or clock["generated"] != "0"):
            status |= fail(f"clock {clock['name']} on {clock['sources'] or 'no port'} "
                           f"is not the clock of the {CLOCK_PORT} port")
        if clock["period"] != CLOCK_PERIOD or clock["waveform"] != [0.0, CLOCK_PERIOD / 2]:
            status |= fail(f"clock {clock['name']} period {clock['period']} ps waveform {clock['waveform']}, "
                           f"expected {CLOCK_PERIOD:.0f} ps")
    faults = port_faults(ports, expected_ports)
    if faults:
        first = min(faults)
        status |= fail(f"{len(faults)} ports without a min and a max delay, first {first} {faults[first]}")
    if exceptions:
        status |= fail(f"{len(exceptions)} timing exceptions or pin delays, first {exceptions[0]}")
    if unconstrained:
        status |= fail(f"{unconstrained} unconstrained endpoints")
    if not setup_clean:
        status |= fail(f"check_setup: {'; '.join(setup_warnings) or 'failed without a warning'}")

    # TIMING
    # A unit without flops has no clock tree, and one without reset flops
    # has no recovery or removal check, so those figures are not expected.
    # Any other path group the report shows is checked as well.
    groups = {key[2] for key in slacks} | {"clk"} | ({"asynchronous"} if reset else set())
    for corner in CORNERS:
        for delay in DELAYS:
            for group in sorted(groups):
                key = (corner, delay, group)
                check = CHECK_NAMES.get((delay, group), f"{delay} delay {group}")
                if key not in slacks:
                    status |= fail(f"no {check} path reported at {corner}")
                elif slacks[key][0] < 0 or slacks[key][1]:
                    status |= fail(f"{check} slack {slacks[key][0]:.2f} ps (VIOLATED) at {corner}"
                                   if slacks[key][1] else f"{check} slack {slacks[key][0]:.2f} ps at {corner}")
    if not reset and "asynchronous" in groups:
        status |= fail("asynchronous path reported without reset flops")
    violated_lines = len(re.findall(r"\(VIOLATED\)", corner_text))
    if violated_lines:
        status |= fail(f"{violated_lines} lines of 6_finish_corners.rpt say VIOLATED")

    for corner in CORNERS:
        if clocked and corner not in latency:
            status |= fail(f"no clock latency reported at {corner}")

    # The flow's own worst slacks over both corners must agree.
    for metric in ("finish__timing__setup__ws", "finish__timing__hold__ws",
                   "finish__timing__drv__setup_violation_count", "finish__timing__drv__hold_violation_count"):
        value = finish.get(metric)
        if not isinstance(value, (int, float)) or math.isnan(value):
            status |= fail(f"6_report.json has no {metric}")
        elif value < 0 or (metric.endswith("_count") and value != 0):
            status |= fail(f"{metric} is {value}")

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
        row = " ".join(f"{check} {slacks.get((corner, delay, group), (float('nan'),))[0]:.2f}"
                       for (delay, group), check in CHECK_NAMES.items())
        print(f"{corner} {row}")
    for corner in CORNERS:
        if corner in latency:
            print(f"{corner} clock_latency {latency[corner][0]:.2f} {latency[corner][1]:.2f}")
    for clock in clocks:
        print(f"clock {clock['name']} period {clock['period']:.2f}")
    print(f"ports_with_min_max {len(expected_ports - set(faults))} of {len(expected_ports)}")
    print(f"timing_exceptions {len(exceptions)} unconstrained_endpoints {unconstrained}")
    print(f"drc {drc} unrouted {len(unrouted)} of {nets} nets")
    print(f"unannotated_drivers {len(bare)} (and {unloaded} without a load) "
          f"partially_unannotated {len(annotation['partially unannotated'])}")
    print("PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # a crash is reported as a failure, never as a pass
        print(f"FAIL {type(error).__name__}: {error}")
        sys.exit(1)
