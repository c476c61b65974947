#!/usr/bin/env python3
"""Elaboration log check"""

import re
import sys

HEADER = re.compile(r"generated-by: gatesyn \S+.*")
MESSAGE = re.compile(r"(Error|ERROR|Warning|Note|Info): \[([A-Z]+-\d+)\] (.*)")

# A read that can pass the end of its array has no defined value in the
# netlist. gatesyn only warns (SV-276), so the check fails on the code or,
# should the code change, on the text.
PAST_END_CODE = "SV-276"
PAST_END_TEXT = re.compile(r"\bcan pass the end of\b")

# Lines of the port path report of port_paths.tcl
GROUP = re.compile(r"group (\w+) (\d+) (\d+)")
OUTPUT = re.compile(r"output (\w+) (\d+)((?: \w+)*)")
END = re.compile(r"end (\d+)")


def read_lines(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read().splitlines(), None
    except OSError as error:
        return None, str(error)


def check_paths(path):
    """Return the failures of a port path report, every input-to-output path among them."""
    lines, error = read_lines(path)
    if lines is None:
        return [error]
    failures = []
    groups = outputs = starts = 0
    end = None
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        group, output, last = GROUP.fullmatch(line), OUTPUT.fullmatch(line), END.fullmatch(line)
        if end is not None:
            failures.append(f"{where}: line after the end '{line[:80]}'")
        elif group:
            groups += 1
            if group[2] == "0" or group[3] == "0":
                failures.append(f"{where}: no output or no input port named {group[1]}_*")
        elif output:
            outputs += 1
            starts += int(output[2])
            for source in output[3].split():
                failures.append(f"combinational path from {source} to {output[1]}")
        elif last:
            end = int(last[1])
        else:
            failures.append(f"{where}: unparsed line '{line[:80]}'")

    # A report cut short, or a trace that found nothing at all, is no answer
    if end is None or end != outputs:
        failures.append(f"{path}: incomplete, {outputs} output ports before the end line")
    if not groups or not outputs or not starts:
        failures.append(f"{path}: {groups} port groups, {outputs} output ports, {starts} start points")
    print(f"elab: {path}: {outputs} output ports traced to {starts} start points")
    return failures


def main(argv):
    if len(argv) not in (2, 3):
        print("usage: elab_log.py LOG [PATH_REPORT]")
        return 1
    path = argv[1]
    lines, error = read_lines(path)
    if lines is None:
        print(f"elab: {error}")
        return 1

    # Sort every line of the log
    header = False
    counts = {"Error": 0, "Warning": 0, "Note": 0, "Info": 0}
    failures = []
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        if HEADER.fullmatch(line):
            header = True
            continue
        match = MESSAGE.fullmatch(line)
        if not match:
            failures.append(f"{path}:{number}: unparsed line '{line[:80]}'")
            continue
        severity, code, text = match.groups()
        severity = severity.capitalize()
        counts[severity] += 1
        if severity == "Error":
            failures.append(f"error: {code} {text}")
        elif code == PAST_END_CODE or PAST_END_TEXT.search(text):
            failures.append(f"read past an array end: {code} {text}")

    if not header:
        failures.append(f"{path}: no header line of the tool")
    if len(argv) == 3:
        failures += check_paths(argv[2])
    print(f"elab: {path}: {counts['Error']} errors, {counts['Warning']} warnings, "
          f"{counts['Note']} notes, {len(failures)} failing")
    for failure in failures:
        print(f"elab: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
