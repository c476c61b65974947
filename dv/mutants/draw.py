#!/usr/bin/env python3
"""Draw mutant lines from RTL files and append rows to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+ 1'b1", "+ 2'd2"),
    (r" - 1'b1", " - 2'd2"),
    (r"(?<![<>=!+\-])\+(?![+=:])", "-"),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|pending|count|ptr|last|first|busy|done|stall|full|empty|idle|err")


def mutate(text):
    """Return (old, new) for the first operator that applies, or None."""
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            start, end = match.span()
            return code[start:end], replacement
    return None


def mutable(line):
    stripped = line.strip()
    if not stripped or stripped.startswith("//") or stripped.startswith("`"):
        return False
    if re.search(r"\b(assert|assume|cover|property|\$error|\$display|localparam|parameter|import)\b", stripped):
        return False
    if re.match(r"(logic|wire|input|output|typedef|for\s*\(|function|module)\b", stripped):
        return False
    return mutate(stripped) is not None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--test", required=True, help="test that must catch mutants of these files")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="yuma")
    parser.add_argument("--control", type=int, help="how many of the lines come from control logic")
    parser.add_argument("files", nargs="+", help="FILE or FILE:FIRST-LAST")
    args = parser.parse_args()

    # List candidate lines, split into control and data lines
    candidates = {"control": [], "data": []}
    for spec in args.files:
        # Take FILE or FILE:FIRST-LAST to draw from a line range only
        name, _, span = spec.partition(":")
        first, _, last = span.partition("-")
        first = int(first) if first else 1
        last = int(last) if last else None
        checks = False
        for number, line in enumerate(Path(name).read_text().splitlines(), start=1):
            if number < first or (last is not None and number > last):
                continue
            # Skip the assertion section of a module
            if line.strip().startswith("`ifndef SYNTHESIS"):
                checks = True
            elif checks and line.strip().startswith("`endif"):
                checks = False
            if not checks and mutable(line):
                kind = "control" if CONTROL_WORDS.search(line) else "data"
                candidates[kind].append(f"{name}:{number}")

    # Draw half the lines from control logic with shuf, unless told otherwise
    table = Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else ["id\tfile\tline\tkind\told\tnew\ttest"]
    next_id = 1 + max((int(row.split("\t")[0][1:]) for row in rows[1:] if row.strip()), default=0)
    drawn = []
    control = (args.count + 1) // 2 if args.control is None else args.control
    for kind, count in (("control", control), ("data", args.count - control)):
        pool = "\n".join(candidates[kind]) + "\n"
        picked = subprocess.run(
            f"shuf -n {count} --random-source=<(yes {args.seed})",
            input=pool, capture_output=True, text=True, check=True, shell=True,
            executable="/bin/bash")
        drawn += [(kind, entry) for entry in picked.stdout.split()]

    for kind, entry in drawn:
        name, number = entry.rsplit(":", 1)
        line = Path(name).read_text().splitlines()[int(number) - 1]
        old, new = mutate(line.strip())
        rows.append(f"M{next_id:02d}\t{name}\t{number}\t{kind}\t{old}\t{new}\t{args.test}")
        print(f"drew M{next_id:02d} {name}:{number} {kind} '{old}' -> '{new}'")
        next_id += 1
    table.write_text("\n".join(rows) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
