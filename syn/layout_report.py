#!/usr/bin/env python3
"""Usage: syn/layout_report.py REPORTS_DIR LOGS_DIR SDC (the flow's folders of the design and its constraints)"""

import json
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
END_LINE = re.compile(r"^\S.*\s-?\d+(?:\.\d+)?\s+-?\d+(?:\.\d+)?\s+(-?\d+(?:\.\d+)?) \((?:MET|VIOLATED)\)\s*$")
GROUP_LINE = re.compile(r"^\S+ group \S+\s*$")
SUMMARY_LINE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)\s*$")
LATENCY_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)\s+latency\s*$")
SDC_FIGURE = re.compile(r"^set (tree_earliest_bc|tree_latest_bc) (\d+(?:\.\d+)?)\s*$", re.MULTILINE)
PEAK_MEMORY = re.compile(r"Peak memory: (\d+)KB")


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


def port_hold(lines, name, port_side):
    # Summary rows of the worst hold paths, worst first. The port is the startpoint of an
    # input path and the endpoint of an output path.
    rows = []
    for line in lines:
        text = line.strip()
        if not text or text.startswith("Startpoint") or set(text) == {"-"}:
            continue
        match = SUMMARY_LINE.match(text)
        if not match:
            raise ReportError(f"cannot read line in section {name}: {text}")
        port = match.group(1) if port_side == "start" else match.group(3)
        rows.append((float(match.group(5)), port))
    if not rows:
        raise ReportError(f"no port path in section {name}")
    return sorted(rows)


def clock_tree(lines):
    # Earliest and latest arrival of the rising edge at the register clock pins, the edge
    # that the flops and the port clocks use.
    edge = None
    figures = None
    for line in lines:
        text = line.strip()
        if "->" in text:
            edge = text
        match = LATENCY_LINE.match(line)
        if match and edge == "rise -> rise":
            figures = float(match.group(1)), float(match.group(2))
    if figures is None:
        raise ReportError("no rising-edge latency line in section clock_tree_bc")
    return figures


def port_clock_figures(sdc):
    figures = dict(SDC_FIGURE.findall(read(sdc)))
    for name in ("tree_earliest_bc", "tree_latest_bc"):
        if name not in figures:
            raise ReportError(f"{sdc} sets no {name}")
    return float(figures["tree_earliest_bc"]), float(figures["tree_latest_bc"])


def peak_memory(logs):
    peaks = [int(value) for log in sorted(logs.glob("*.log"))
             for value in PEAK_MEMORY.findall(log.read_text(errors="replace"))]
    if not peaks:
        raise ReportError(f"no peak memory figure in the logs of {logs}")
    return max(peaks) / 1024 / 1024


def slack_figures(found, check, corner):
    name = f"{check}_{corner}"
    worst = worst_slack(section(found, name), name)
    total, failing = total_negative_slack(section(found, f"{name}_failing"), f"{name}_failing")
    return worst, total, failing


def main():
    if len(sys.argv) != 4:
        print(__doc__, file=sys.stderr)
        return 2
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    sdc = Path(sys.argv[3])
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
        inputs = port_hold(section(found, "port_hold_in_bc"), "port_hold_in_bc", "start")
        outputs = port_hold(section(found, "port_hold_out_bc"), "port_hold_out_bc", "end")
        tree_earliest, tree_latest = clock_tree(section(found, "clock_tree_bc"))
        sender, receiver = port_clock_figures(sdc)
        memory = peak_memory(logs)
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
        ("Input hold WNS, BC", f"{inputs[0][0]:.1f} ps ({inputs[0][1]})"),
        ("Output hold WNS, BC", f"{outputs[0][0]:.1f} ps ({outputs[0][1]})"),
        ("Clock tree, BC", f"{tree_earliest:.1f} ps to {tree_latest:.1f} ps"),
        ("Port clocks, hold", f"sender {sender:.1f} ps ({tree_earliest - sender:.1f} ps before the "
                              f"tree), receiver {receiver:.1f} ps ({receiver - tree_latest:.1f} ps "
                              f"after it)"),
        ("Router DRC violations", str(drc)),
        ("Antenna violations", f"{antenna_nets} nets, {antenna_pins} pins"),
        ("Core area", f"{core_area:.0f} um2"),
        ("Utilization", f"{used:.1f}% ({design_area:.0f} um2 of cells and macros)"),
        ("Macros", str(macros)),
        ("Cells", f"{cells} ({logic_cells} without tap and fill cells)"),
        ("Peak memory", f"{memory:.1f} GB"),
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
    for kind, rows in (("input", inputs), ("output", outputs)):
        missed = [f"{port} {slack:.1f} ps" for slack, port in rows if slack < 0]
        if missed:
            failures.append(f"negative {kind} hold slack at BC: {', '.join(missed)}")
    # The port clocks stand for neighbours whose trees are like ours, so the tree must stay
    # within them.
    if tree_earliest < sender:
        failures.append(f"the clock tree reaches a flop at {tree_earliest:.1f} ps at BC, before "
                        f"the {sender:.1f} ps of tree_earliest_bc in the constraints")
    if tree_latest > receiver:
        failures.append(f"the clock tree reaches a flop at {tree_latest:.1f} ps at BC, after "
                        f"the {receiver:.1f} ps of tree_latest_bc in the constraints")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if antenna_nets or antenna_pins:
        failures.append("antenna violations")
    for failure in failures:
        print(f"layout report: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
