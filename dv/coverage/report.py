#!/usr/bin/env python3
"""Merge the coverage of the Verilator test runs and hold the RTL of the slice to its target."""

import argparse
import os
import re
import subprocess
import sys
from collections import OrderedDict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

SUMMARY_LINE = re.compile(r"^\s+(\w+)\s+:\s+([\d.]+)%\s+\(\s*(\d+)/\s*(\d+)\)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


# RUNS
# A run that passed must have left data. Runs that failed are listed and not merged, and
# any but a known failure fails the target, because the figure would leave out its run.
def collect_runs(test_dir):
    jobs = test_dir / "jobs.txt"
    if not jobs.is_file():
        fail(f"{jobs} is missing, so there are no test runs to merge (run make test first)")
    merged, skipped = [], []
    for number, line in enumerate(jobs.read_text().splitlines(), 1):
        fields = line.split("\t")
        if len(fields) != 7:
            fail(f"{jobs}:{number} is not a job line: {line!r}")
        name, simulator, known = fields[0], fields[1], fields[6]
        if simulator != "VERILATOR":
            continue
        run_dir = test_dir / f"{name}.verilator"
        result_file = run_dir / "result"
        result = result_file.read_text().strip() if result_file.is_file() else "CRASH"
        data = run_dir / "coverage.dat"
        if result != "PASS":
            skipped.append((name, result, known))
            continue
        if not data.is_file():
            fail(f"{name} passed in Verilator but left no {data}")
        if not any(line.startswith("C '") for line in data.open()):
            fail(f"{name} passed in Verilator but {data} holds no coverage point")
        merged.append(data)
    if not merged:
        fail(f"no Verilator run of {jobs} passed, so there is nothing to merge")
    return merged, skipped


# POINTS
def read_points(path):
    points = []
    with path.open() as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                fail(f"{path}:{number} is not a coverage point: {line[:80]!r}")
            fields = OrderedDict()
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                fail(f"{path}:{number} has no file, line or type")
            points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with path.open("w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def list_files(file_list, seen=None):
    seen = set() if seen is None else seen
    files = []
    for line in Path(file_list).read_text().splitlines():
        line = line.strip().replace("${CF_ROOT}", str(ROOT))
        if not line or line.startswith("//") or line.startswith("+"):
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            files += list_files(line[3:].strip(), seen)
        elif line.endswith(".sv") or line.endswith(".v"):
            path = os.path.realpath(line)
            if path not in seen:
                seen.add(path)
                files.append(path)
        else:
            fail(f"{file_list}: unparsed line {line!r}")
    return files


# EXCLUSIONS
# A line names a file, a piece of text that must occur on exactly one of its lines, and the
# reason. Every point that starts on that line is taken out.
def read_exclusions(path, rtl_files):
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            fail(f"{path}:{number} needs file, text and reason separated by tabs")
        name, text, reason = (field.strip() for field in fields)
        source = os.path.realpath(ROOT / name)
        if source not in rtl_files:
            fail(f"{path}:{number}: {name} is not an RTL file of the slice")
        found = [index for index, body in enumerate(Path(source).read_text().splitlines(), 1)
                 if text in body]
        if len(found) != 1:
            fail(f"{path}:{number}: {text!r} is on {len(found)} lines of {name}, not one")
        exclusions.append((source, found[0], name, reason))
    return exclusions


def tool_summary(tool, data):
    output = subprocess.run([tool, "--report", "summary", str(data)], capture_output=True,
                            text=True, check=False)
    if output.returncode != 0:
        fail(f"{tool} --report summary failed: {output.stderr.strip()}")
    figures = {}
    for line in output.stdout.splitlines()[1:]:
        match = SUMMARY_LINE.match(line)
        if not match:
            fail(f"unparsed line from {tool}: {line!r}")
        figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures:
            fail(f"{tool} gave no {kind} figure")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-target", required=True, type=int)
    parser.add_argument("--branch-target", required=True, type=int)
    parser.add_argument("--tool", required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    report = []

    def say(text=""):
        print(text)
        report.append(text)

    runs, skipped = collect_runs(args.tests)
    merged = args.out / "merged.dat"
    step = subprocess.run([args.tool, "--write", str(merged)] + [str(run) for run in runs],
                          capture_output=True, text=True, check=False)
    if step.returncode != 0 or not merged.is_file():
        fail(f"{args.tool} could not merge the runs: {step.stderr.strip()}")
    points = read_points(merged)

    rtl_files = list_files(args.list)
    if not rtl_files:
        fail(f"{args.list} names no RTL file")
    exclusions = read_exclusions(args.exclusions, set(rtl_files))
    excluded = {(source, line) for source, line, _, _ in exclusions}

    # RTL POINTS
    # The same source point is merged over every module variant and testbench.
    rtl = OrderedDict()
    used = set()
    covergroups = OrderedDict()
    for fields, count in points:
        if fields["t"] == "covergroup":
            key = (fields.get("page", ""), fields.get("h", ""), fields.get("bin", ""))
            covergroups[key] = covergroups.get(key, 0) + count
            continue
        source = os.path.realpath(fields["f"])
        if source not in rtl_files:
            continue
        if fields["t"] not in ("line", "branch"):
            fail(f"unexpected point type {fields['t']} in {fields['f']}")
        if (source, int(fields["l"])) in excluded:
            used.add((source, int(fields["l"])))
            continue
        key = (source, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        if key in rtl:
            rtl[key][1] += count
        else:
            fields["h"] = fields.get("page", "").split("/")[-1]
            rtl[key] = [fields, count]
    for source, line, name, _ in exclusions:
        if (source, line) not in used:
            fail(f"the exclusion at {name}:{line} takes out no coverage point")
    rtl_data = args.out / "rtl.dat"
    write_points(rtl_data, [(fields, count) for fields, count in rtl.values()])

    # FIGURES
    totals = {"line": [0, 0], "branch": [0, 0]}
    per_file = OrderedDict((source, {"line": [0, 0], "branch": [0, 0]}) for source in rtl_files)
    unhit = []
    for (source, line, _, kind, arm), (fields, count) in rtl.items():
        per_file[source][kind][1] += 1
        totals[kind][1] += 1
        if count:
            per_file[source][kind][0] += 1
            totals[kind][0] += 1
        else:
            unhit.append((source, line, kind, arm))
    tool = tool_summary(args.tool, rtl_data)
    for kind in ("line", "branch"):
        if tuple(totals[kind]) != tool[kind]:
            fail(f"{kind} points {totals[kind]} disagree with {args.tool} {tool[kind]}")

    say(f"Runs merged: {len(runs)} Verilator runs that passed")
    for name, result, known in skipped:
        say(f"Not merged: {name} ({result}{', known failure' if known else ''})")
    say()
    say(f"{'File':34} {'Lines':>16} {'Branches':>16}")
    for source, figures in per_file.items():
        name = os.path.relpath(source, ROOT)
        line_hit, line_total = figures["line"]
        branch_hit, branch_total = figures["branch"]
        if not line_total and not branch_total:
            say(f"{name:34} {'no points':>16}")
            continue
        say(f"{name:34} {percent(line_hit, line_total)} {line_hit:4}/{line_total:<4}"
            f" {percent(branch_hit, branch_total)} {branch_hit:4}/{branch_total:<4}")
    line_hit, line_total = totals["line"]
    branch_hit, branch_total = totals["branch"]
    say(f"{'Total':34} {percent(line_hit, line_total)} {line_hit:4}/{line_total:<4}"
        f" {percent(branch_hit, branch_total)} {branch_hit:4}/{branch_total:<4}")
    say()
    say(f"Exclusions: {len(exclusions)} lines of {args.exclusions}")

    with (args.out / "unhit.txt").open("w") as handle:
        for source, line, kind, arm in sorted(unhit):
            text = Path(source).read_text().splitlines()[line - 1].strip()
            handle.write(f"{os.path.relpath(source, ROOT)}:{line}\t{kind} {arm}\t{text}\n")
    say(f"Unhit points: {len(unhit)}, listed in {args.out / 'unhit.txt'}")
    subprocess.run([args.tool, "--annotate", str(args.out / "annotate"), str(rtl_data)],
                   capture_output=True, check=False)

    # COVER POINTS
    if not covergroups:
        fail("the runs hold no covergroup bin")
    missed = [key for key, count in covergroups.items() if count == 0]
    say()
    say(f"Covergroup bins: {len(covergroups) - len(missed)} of {len(covergroups)} hit")
    for page, hierarchy, _ in missed:
        say(f"Unhit bin: {page.split('/')[-1]} {hierarchy}")

    (args.out / "summary.txt").write_text("\n".join(report) + "\n")
    unexpected = [name for name, _, known in skipped if not known]
    if unexpected:
        print(f"coverage: {len(unexpected)} Verilator runs failed that are not known failures")
        return 1
    passed = (line_total and line_hit * 100 >= args.line_target * line_total and
              branch_total and branch_hit * 100 >= args.branch_target * branch_total)
    verdict = "met" if passed else "missed"
    print(f"coverage: line {percent(line_hit, line_total).strip()}, branch"
          f" {percent(branch_hit, branch_total).strip()}, target {args.line_target}% line and"
          f" {args.branch_target}% branch {verdict}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
