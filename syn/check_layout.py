#!/usr/bin/env python3
# Layout report check

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"
FIGURE_LINES = {
    "design": re.compile(r"design (\S+)$"),
    "cells": re.compile(r"cells (\d+)$"),
    "macros": re.compile(r"macros (\d+)$"),
    "cell_area": re.compile(rf"cell_area {NUMBER}$"),
    "macro_area": re.compile(rf"macro_area {NUMBER}$"),
    "nets": re.compile(r"nets (\d+)$"),
    "unrouted_nets": re.compile(r"unrouted_nets (\d+)$"),
    "routed": re.compile(r"routed ([01])$"),
}
SLACK_LINE = re.compile(rf"(setup|hold)_slack (\S+) {NUMBER}$")
CLOCK_PERIOD = 2222.0
CLOCK_PORT = "clk_i"
CLOCK_LINE = re.compile(rf"create_clock -name (\S+) -period {NUMBER}\b")
DELAY_LINE = re.compile(rf"set_(input|output)_delay {NUMBER} -clock \[get_clocks {{io_clock}}\] -(min|max) "
                        r"-add_delay \[get_ports {([^}]*)}\]$")
LATENCY_LINE = re.compile(rf"set_clock_latency -source -(early|late) {NUMBER} \[get_clocks {{io_clock}}\]$")
LIBRARY_CORNER = {"WC": "_SS_", "BC": "_FF_"}
EXCEPTION_LINE = re.compile(r"set_(false_path|multicycle_path|max_delay|min_delay|disable_timing|"
                            r"case_analysis|clock_groups|timing_derate)\b")
DRC_LINES = (
    re.compile(r"violation type: .+$"),
    re.compile(r"srcs:( .*)?$"),
    re.compile(r"bbox = \( *-?[\d.]+, *-?[\d.]+ *\) - \( *-?[\d.]+, *-?[\d.]+ *\) on Layer \S+$"),
    re.compile(r"congestion information: .*$"),
)


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def read_figures(path):
    figures = {}
    for number, line in enumerate(read_report(path), 1):
        line = line.strip()
        if not line:
            continue
        slack = SLACK_LINE.match(line)
        if slack:
            kind, corner, value = slack.groups()
            figures[f"{kind}_{corner}"] = float(value)
            continue
        for key, pattern in FIGURE_LINES.items():
            match = pattern.match(line)
            if match:
                figures[key] = match.group(1)
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")

    # Require every figure, including both checks at both corners
    wanted = list(FIGURE_LINES) + [f"{kind}_{corner}" for corner in CORNERS
                                   for kind in ("setup", "hold")]
    missing = [key for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing section {', '.join(missing)}")
    return figures


def count_violations(path):
    violations = 0
    for number, line in enumerate(read_report(path), 1):
        line = line.strip()
        if not line:
            continue
        if not any(pattern.match(line) for pattern in DRC_LINES):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if line.startswith("violation type:"):
            violations += 1
    return violations


def read_flow_figure(path, label):
    for line in read_report(path):
        match = re.match(rf"{label} {NUMBER}$", line.strip())
        if match:
            return float(match.group(1))
    raise ReportError(f"{path}: missing section {label}")


def read_design_name(path):
    names = re.findall(r"^\s*module\s+(\S+)", "\n".join(read_report(path)), re.M)
    if len(names) != 1:
        raise ReportError(f"{path}: {len(names)} modules, expected one")
    return names[0]


def read_ports(path, design):
    text = "\n".join(read_report(path))
    match = re.search(rf"\bmodule\s+{re.escape(design)}\b(.*?)\bendmodule", text, re.S)
    if not match:
        raise ReportError(f"{path}: module {design} not found")
    ports = {}
    for declaration in re.finditer(r"^\s*(input|output)\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]+);",
                                   match.group(1), re.M):
        direction, high, low, names = declaration.groups()
        for name in names.split(","):
            name = name.strip()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{path}: module {design} has no ports")
    return ports


def check_libraries(line):
    faults = []
    cell_libraries = {corner: 0 for corner in LIBRARY_CORNER}
    for entry in line[len("# libraries:"):].split(","):
        match = re.match(r"\s*(\S+) -corner (\S+)$", entry)
        if not match:
            raise ReportError(f"unparsed library entry: {entry}")
        library, corner = match.groups()
        if not library.startswith("asap7sc7p5t_"):
            continue
        if corner not in LIBRARY_CORNER or LIBRARY_CORNER[corner] not in library:
            faults.append(f"{library} linked at {corner}")
        else:
            cell_libraries[corner] += 1
    for corner, count in cell_libraries.items():
        if count == 0:
            faults.append(f"no cell library at {corner}")
    return faults


def check_constraints(path, ports):
    faults = []
    periods = {}
    delays = {}
    latencies = set()
    libraries = None
    for number, line in enumerate(read_report(path), 1):
        line = line.strip()
        if line.startswith("# libraries:"):
            libraries = check_libraries(line)
            continue
        latency = LATENCY_LINE.match(line)
        if latency:
            latencies.add(latency.group(1))
            continue
        if EXCEPTION_LINE.match(line):
            faults.append(f"timing exception at {path.name}:{number}")
            continue
        clock = CLOCK_LINE.match(line)
        if clock:
            periods[clock.group(1)] = float(clock.group(2))
            continue
        delay = DELAY_LINE.match(line)
        if delay:
            kind, value, bound, names = delay.groups()
            for name in names.split():
                delays.setdefault((name, kind), {})[bound] = float(value)

    # Require the libraries of each corner, the port clock's latencies, the stated clock, and a
    # minimum and a maximum delay on every port but the clock
    if libraries is None:
        raise ReportError(f"{path}: missing section libraries")
    faults += libraries
    if latencies != {"early", "late"}:
        faults.append("port clock without its early and late latency")
    for clock in ("core_clock", "io_clock"):
        if periods.get(clock) != CLOCK_PERIOD:
            faults.append(f"{clock} period {periods.get(clock)}, expected {CLOCK_PERIOD}")
    unbounded = []
    for name, direction in sorted(ports.items()):
        if name == CLOCK_PORT:
            continue
        bounds = delays.get((name, direction), {})
        if "min" not in bounds or "max" not in bounds or bounds["min"] >= bounds["max"]:
            unbounded.append(name)
    if unbounded:
        faults.append(f"{len(unbounded)} ports without separate minimum and maximum delays "
                      f"({', '.join(unbounded[:4])})")
    return faults


def check_layout(work):
    design = work.name
    reports = work / "reports" / "asap7" / design / "base"
    figures = read_figures(reports / "6_layout.rpt")
    if figures["design"] != design:
        raise ReportError(f"{reports / '6_layout.rpt'}: design {figures['design']}, expected {design}")
    figures["drc"] = count_violations(reports / "5_route_drc.rpt")
    results = work / "results" / "asap7" / design / "base"
    ports = read_ports(results / "6_final.v", read_design_name(results / "6_final.v"))
    gaps = [line for line in read_report(reports / "6_check_setup.rpt") if line.strip()]

    # Cross-check the worst setup slack with the flow's own final report
    flow_setup = read_flow_figure(reports / "6_finish.rpt", "worst slack max")
    own_setup = min(figures[f"setup_{corner}"] for corner in CORNERS)
    if abs(flow_setup - own_setup) > 0.1:
        raise ReportError(f"worst setup slack {own_setup} disagrees with {flow_setup} of 6_finish.rpt")

    # Judge the layout
    faults = check_constraints(reports / "6_layout.sdc", ports)
    if gaps:
        faults.append(f"{len(gaps)} lines of constraint gaps in 6_check_setup.rpt")
    if int(figures["unrouted_nets"]) != 0 or figures["routed"] != "1":
        faults.append(f"{figures['unrouted_nets']} unrouted nets, routed {figures['routed']}")
    if figures["drc"] != 0:
        faults.append(f"{figures['drc']} DRC violations")
    for limit in ("slew", "cap", "fanout"):
        count = read_flow_figure(reports / "6_finish.rpt", f"max {limit} violation count")
        if count != 0:
            faults.append(f"{count:.0f} max {limit} violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_{corner}"] < 0:
                faults.append(f"negative {kind} slack at {corner}")
    return figures, faults


def main(folders):
    if not folders:
        print("usage: check_layout.py LAYOUT_FOLDER...")
        return 2
    status = 0
    header = (f"{'unit':<16} {'cells':>8} {'area um2':>10} {'macros':>6} "
              f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'DRC':>4}  result")
    print(header)
    for folder in folders:
        work = Path(folder)
        try:
            figures, faults = check_layout(work)
        except ReportError as error:
            print(f"{work.name:<16} FAIL: {error}")
            status = 1
            continue
        area = float(figures["cell_area"]) + float(figures["macro_area"])
        result = "PASS" if not faults else "FAIL: " + ", ".join(faults)
        if faults:
            status = 1
        print(f"{figures['design']:<16} {figures['cells']:>8} {area:>10.1f} {figures['macros']:>6} "
              f"{figures['setup_WC']:>9.1f} {figures['hold_WC']:>8.1f} "
              f"{figures['setup_BC']:>9.1f} {figures['hold_BC']:>8.1f} {figures['drc']:>4}  {result}")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
