#!/usr/bin/env python3
"""Splits a netlist that keeps the unit modules into the equivalence jobs of its units.

plan NETLIST TOP UNIT..   prints one line for each job: its unit, the unit's ancestors and the
                          kept modules that stay black boxes in the job
write NETLIST OUT BOX..   copies NETLIST to OUT without the modules named, which the job then
                          reads as black boxes
summary JOB STATUS SECONDS REPORT
                          prints the line of one job: verdict, exit status, wall time and peak
                          memory from its report
"""

import json
import re
import sys

MODULE = re.compile(r"^module\s+(\S+)\s*\(")
INSTANCE = re.compile(r"^\s*(\\?\S+)\s+(\\\S+\s|\S+)\s*\(")


def read_modules(netlist):
    """Returns the modules of the netlist in order, each with the modules it instantiates."""
    modules = {}
    order = []
    current = None
    with open(netlist) as handle:
        for line in handle:
            if current is None:
                match = MODULE.match(line)
                if match:
                    current = match.group(1)
                    if current in modules:
                        sys.exit(f"eqcheck_units: module {current} is written twice in {netlist}")
                    modules[current] = []
                    order.append(current)
            elif line.startswith("endmodule"):
                current = None
            else:
                match = INSTANCE.match(line)
                if match:
                    modules[current].append(match.group(1))
    if current is not None:
        sys.exit(f"eqcheck_units: module {current} of {netlist} has no endmodule")
    return modules, order


def plan(netlist, top, units):
    modules, _ = read_modules(netlist)
    if top not in modules:
        sys.exit(f"eqcheck_units: the top {top} is not in {netlist}")
    missing = [unit for unit in units if unit not in modules]
    if missing:
        sys.exit(f"eqcheck_units: {' '.join(missing)} not kept in {netlist}")

    # Each kept unit has exactly one place, below the top or below another unit.
    parents = {}
    for name, children in modules.items():
        for child in children:
            if child in units:
                if child in parents:
                    sys.exit(f"eqcheck_units: {child} has more than one instance in {netlist}")
                parents[child] = name
    for unit in units:
        if unit not in parents:
            sys.exit(f"eqcheck_units: {unit} is not instantiated in {netlist}")

    def ancestors(name):
        chain = []
        while name in parents:
            name = parents[name]
            if name == top:
                break
            chain.append(name)
        return chain

    for job in [top] + list(units):
        open_modules = set(ancestors(job)) | {job}
        boxes = [unit for unit in units if unit not in open_modules]
        print(job, ",".join(ancestors(job)) or "-", " ".join(boxes))


def write(netlist, out, boxes):
    boxes = set(boxes)
    modules, _ = read_modules(netlist)
    unknown = boxes - set(modules)
    if unknown:
        sys.exit(f"eqcheck_units: {' '.join(sorted(unknown))} not in {netlist}")
    skipping = False
    with open(netlist) as source, open(out, "w") as target:
        for line in source:
            if not skipping:
                match = MODULE.match(line)
                if match and match.group(1) in boxes:
                    skipping = True
                    continue
                target.write(line)
            elif line.startswith("endmodule"):
                skipping = False


def summary(job, status, seconds, report_file):
    verdict, wall, peak, note = "none", f"{seconds}", "-", ""
    try:
        with open(report_file) as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        note = f"no report: {error}"
    else:
        verdict = report.get("verdict") or "none"
        resources = report.get("resources") or {}
        if "wall_s" in resources:
            wall = f"{resources['wall_s']:.1f}"
        if "peak_rss_mb" in resources:
            peak = f"{resources['peak_rss_mb']}"
        if report.get("exit_code") != int(status):
            verdict = "none"
            note = f"the report gives exit {report.get('exit_code')}"
        else:
            note = (report.get("why") or "")[:120]
    # Only exit 0 with the verdict of the report passes.
    if int(status) != 0 and verdict == "EQUIVALENT":
        verdict = "none"
    print(f"{job:<20} {verdict:<14} {status:>6} {wall:>10} {peak:>8}  {note}".rstrip())


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "plan":
        plan(sys.argv[2], sys.argv[3], sys.argv[4:])
    elif len(sys.argv) >= 4 and sys.argv[1] == "write":
        write(sys.argv[2], sys.argv[3], sys.argv[4:])
    elif len(sys.argv) == 6 and sys.argv[1] == "summary":
        summary(*sys.argv[2:])
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
