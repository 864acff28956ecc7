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
    "signal_nets": re.compile(r"signal_nets (\d+)$"),
    "unrouted_nets": re.compile(r"unrouted_nets (\d+)$"),
}
SLACK_LINE = re.compile(rf"(setup|hold)_slack (\S+) {NUMBER}$")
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


def read_flow_worst_setup(path):
    for line in read_report(path):
        match = re.match(rf"worst slack max {NUMBER}$", line.strip())
        if match:
            return float(match.group(1))
    raise ReportError(f"{path}: missing section worst slack max")


def check_layout(work):
    design = work.name
    reports = work / "reports" / "asap7" / design / "base"
    figures = read_figures(reports / "6_layout.rpt")
    if figures["design"] != design:
        raise ReportError(f"{reports / '6_layout.rpt'}: design {figures['design']}, expected {design}")
    figures["drc"] = count_violations(reports / "5_route_drc.rpt")

    # Cross-check the worst setup slack with the flow's own final report
    flow_setup = read_flow_worst_setup(reports / "6_finish.rpt")
    own_setup = min(figures[f"setup_{corner}"] for corner in CORNERS)
    if abs(flow_setup - own_setup) > 0.1:
        raise ReportError(f"worst setup slack {own_setup} disagrees with {flow_setup} of 6_finish.rpt")

    # Judge the layout
    faults = []
    if int(figures["unrouted_nets"]) != 0:
        faults.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["drc"] != 0:
        faults.append(f"{figures['drc']} DRC violations")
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
