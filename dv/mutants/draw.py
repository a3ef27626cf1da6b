#!/usr/bin/env python3
"""Draw RTL lines of the named units (rtl/UNIT.sv, rtl/UNIT_*.sv) into the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

TABLE_HEADER = (
    "# Deliberate one-line faults for mutation testing. Each row is applied to a copy of the\n"
    "# RTL in the build folder, never to rtl/, and its test must fail. Rows are only added.\n"
    "id\tfile\tline\told\tnew\ttest\n"
)

# Fixed fault list, tried in this order. Spaced forms keep to binary operators as formatted.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("1'b0", "1'b1"),
    ("1'b1", "1'b0"),
]

CONDITION = re.compile(r"^(\s*(?:end else )?if \()(.*)(\)( begin)?)$")
CONTROL = re.compile(r"\bif \(|\bcase \(|\?|==|!=|&&|\|\|| < | > | >= ")
SKIP = re.compile(
    r"^\s*($|//|`|module\b|endmodule|import\b|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|typedef\b|logic\b|bit\b|int\b|function\b|endfunction|task\b|endtask|"
    r"for \(|end\s*(:.*)?$|endcase|endgenerate|begin\b|default\b|always|initial\b|final\b)"
)


def mutate(text):
    """Return the faulty line and whether it is control logic, or None."""
    if "\t" in text or "$" in text or "assert" in text:
        return None
    for old, new in OPERATORS:
        if old in text:
            control = old.strip() in ("==", "!=", "&&", "||", "<", ">") or bool(CONTROL.search(text))
            return text.replace(old, new, 1), control
    match = CONDITION.match(text)
    if match:
        return f"{match.group(1)}!({match.group(2)}){match.group(3)}", True
    return None


def added_lines(path, since):
    """Line numbers of path that differ from revision since, or None for every line."""
    if since is None:
        return None
    diff = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "-U0", since, "--", str(path.relative_to(ROOT))],
        check=True, capture_output=True, text=True,
    ).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidates(path):
    """Yield (line number, text, new text, control) for every line that can take a fault.

    Assertions, resets and both sides of SYNTHESIS conditionals (RAM models, macro
    tiling) are left out, because a fault there says nothing of the tests.
    """
    depth = 0
    in_check = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        stripped = raw.strip()
        if re.match(r"`ifn?def SYNTHESIS\b", stripped) or depth and stripped.startswith("`if"):
            depth += 1
        elif depth and stripped.startswith("`endif"):
            depth -= 1
        if stripped.startswith("// ASSERTIONS"):
            in_check = True
        if stripped.startswith("endmodule"):
            in_check = False
        if depth or in_check or SKIP.match(raw) or "rst_n" in stripped:
            continue
        result = mutate(stripped)
        if result:
            yield number, stripped, result[0], result[1]


# Half the rows come from control lines (conditions, comparisons, selects), half from data.
def draw(lines, count, seed):
    """Pick count of the lines with shuf, from a random source fixed by the seed."""
    if count <= 0 or not lines:
        return []
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w+") as pool:
        block = hashlib.sha256(f"cf-mutants-{seed}".encode()).digest()
        for index in range(1 << 14):
            source.write(hashlib.sha256(block + index.to_bytes(4, "little")).digest())
        source.flush()
        pool.write("".join(f"{index}\n" for index in range(len(lines))))
        pool.flush()
        picked = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}", pool.name],
            check=True, capture_output=True, text=True,
        ).stdout.split()
    return [lines[int(index)] for index in picked]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/table.tsv")
    parser.add_argument("--since", help="draw only lines added or changed since this revision")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # Rows already drawn
    if not args.table.exists():
        args.table.write_text(TABLE_HEADER)
    rows = [line.split("\t") for line in args.table.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[1], row[2]) for row in rows}
    next_id = max((int(row[0]) for row in rows), default=0) + 1

    # Candidate lines per class
    control, data = [], []
    for unit in args.units:
        files = sorted(ROOT.glob(f"rtl/{unit}.sv")) + sorted(ROOT.glob(f"rtl/{unit}_*.sv"))
        if not files:
            sys.exit(f"draw: no RTL file for unit {unit}")
        for path in files:
            name = str(path.relative_to(ROOT))
            fresh = added_lines(path, args.since)
            for number, old, new, is_control in candidates(path):
                if fresh is not None and number not in fresh:
                    continue
                if (name, str(number)) not in taken:
                    (control if is_control else data).append((name, number, old, new))

    control_count = min(args.count // 2, len(control))
    data_count = min(args.count - control_count, len(data))
    control_count = min(args.count - data_count, len(control))
    if control_count + data_count < args.count:
        sys.exit(f"draw: only {len(control)} control and {len(data)} data lines to draw from")
    if control_count != args.count // 2:
        print(f"draw: {control_count} control lines, {data_count} data lines", file=sys.stderr)

    picked = draw(control, control_count, args.seed) + draw(data, data_count, args.seed + 1)
    with args.table.open("a") as table:
        for name, number, old, new in picked:
            row = f"{next_id}\t{name}\t{number}\t{old}\t{new}\t{args.test}"
            table.write(row + "\n")
            print(row)
            next_id += 1


if __name__ == "__main__":
    main()
