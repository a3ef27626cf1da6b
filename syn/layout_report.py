#!/usr/bin/env python3
"""Usage: syn/layout_report.py REPORTS_DIR LOGS_DIR (the flow's folders of the design)"""

import json
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
END_LINE = re.compile(r"^\S.*\s-?\d+(?:\.\d+)?\s+-?\d+(?:\.\d+)?\s+(-?\d+(?:\.\d+)?) \((?:MET|VIOLATED)\)\s*$")
GROUP_LINE = re.compile(r"^\S+ group \S+\s*$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def section(found, name):
    if name not in found:
        raise ReportError(f"section {name} is missing from 6_signoff.rpt")
    return found[name]


def worst_slack(lines, name):
    slacks = [float(match.group(1)) for match in map(SLACK_LINE.match, lines) if match]
    if not slacks:
        raise ReportError(f"no path slack in section {name}")
    return min(slacks)


def total_negative_slack(lines, name):
    body = [line for line in lines if line.strip()]
    if [line.strip() for line in body] == ["No paths found."]:
        return 0.0, 0
    total = 0.0
    count = 0
    for line in body:
        if (GROUP_LINE.match(line) or line.lstrip().startswith(("Required", "Endpoint"))
                or set(line.strip()) == {"-"}):
            continue
        match = END_LINE.match(line)
        if not match:
            raise ReportError(f"cannot read line in section {name}: {line.strip()}")
        slack = float(match.group(1))
        if slack < 0:
            total += slack
            count += 1
    return total, count


def single_number(lines, key, name):
    for line in lines:
        words = line.split()
        if len(words) == 2 and words[0] == key:
            try:
                return float(words[1])
            except ValueError:
                break
    raise ReportError(f"no {key} figure in section {name}")


def utilization(lines):
    for line in lines:
        match = re.match(r"^Design area\s+([\d.]+)\s+um\^2\s+([\d.]+)% utilization", line.strip())
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError("no design area line in section area")


def cell_count(lines):
    total = None
    physical = 0
    for line in lines:
        match = re.match(r"^\s*(.+?)\s{2,}(\d+)\s+([\d.]+)\s*$", line)
        if not match:
            continue
        kind = match.group(1).strip().lower()
        if kind == "total":
            total = int(match.group(2))
        elif kind.startswith(("tap cell", "fill cell", "endcap", "well tie", "antenna")):
            physical += int(match.group(2))
    if total is None:
        raise ReportError("no total in section cells")
    return total, total - physical


def drc_count(reports, logs):
    # The router writes an empty report when nothing is left, so its own metric must agree.
    text = read(reports / "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError("5_2_route.json holds no router DRC count")
    counted = int(metrics["detailedroute__route__drc_errors"])
    if counted != listed:
        raise ReportError(f"the router counts {counted} DRC violations and lists {listed}")
    return listed


def antenna_count(logs):
    # check_antennas leaves its report file empty when it finds nothing, so the counts are
    # taken from its last lines in the routing log.
    text = read(logs / "5_2_route.log")
    nets = re.findall(r"Found (\d+) net violations", text)
    pins = re.findall(r"Found (\d+) pin violations", text)
    if not nets or not pins:
        raise ReportError("5_2_route.log holds no antenna violation count")
    return int(nets[-1]), int(pins[-1])


def slack_figures(found, check, corner):
    name = f"{check}_{corner}"
    worst = worst_slack(section(found, name), name)
    total, failing = total_negative_slack(section(found, f"{name}_failing"), f"{name}_failing")
    return worst, total, failing


def main():
    if len(sys.argv) != 3:
        print(__doc__, file=sys.stderr)
        return 2
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    try:
        found = sections(read(reports / "6_signoff.rpt"))
        slacks = {(check, corner): slack_figures(found, check, corner)
                  for check in ("setup", "hold") for corner in ("wc", "bc")}
        reset_release = worst_slack(section(found, "reset_release"), "reset_release")
        core_area = single_number(section(found, "core"), "core_area_um2", "core")
        macros = int(single_number(section(found, "core"), "macros", "core"))
        design_area, used = utilization(section(found, "area"))
        cells, logic_cells = cell_count(section(found, "cells"))
        drc = drc_count(reports, logs)
        antenna_nets, antenna_pins = antenna_count(logs)
    except ReportError as error:
        print(f"layout report: {error}")
        return 1

    setup_wns, setup_tns, setup_failing = slacks["setup", "wc"]
    hold_wns, hold_tns, hold_failing = slacks["hold", "bc"]
    rows = [
        ("Setup WNS, WC", f"{setup_wns:.1f} ps"),
        ("Setup TNS, WC", f"{setup_tns:.1f} ps ({setup_failing} endpoints)"),
        ("Hold WNS, BC", f"{hold_wns:.1f} ps"),
        ("Hold TNS, BC", f"{hold_tns:.1f} ps ({hold_failing} endpoints)"),
        ("Setup WNS, BC", f"{slacks['setup', 'bc'][0]:.1f} ps"),
        ("Hold WNS, WC", f"{slacks['hold', 'wc'][0]:.1f} ps"),
        ("Reset release WNS", f"{reset_release:.1f} ps"),
        ("Router DRC violations", str(drc)),
        ("Antenna violations", f"{antenna_nets} nets, {antenna_pins} pins"),
        ("Core area", f"{core_area:.0f} um2"),
        ("Utilization", f"{used:.1f}% ({design_area:.0f} um2 of cells and macros)"),
        ("Macros", str(macros)),
        ("Cells", f"{cells} ({logic_cells} without tap and fill cells)"),
    ]
    for name, value in rows:
        print(f"{name:24s} {value}")

    # A failing endpoint counts even where the worst path of its section shows none.
    failures = []
    for (check, corner), (worst, _, failing) in slacks.items():
        if worst < 0 or failing:
            failures.append(f"negative {check} slack at {corner.upper()}")
    if reset_release < 0:
        failures.append("negative recovery or removal slack")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if antenna_nets or antenna_pins:
        failures.append("antenna violations")
    for failure in failures:
        print(f"layout report: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
