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


def main(argv):
    if len(argv) != 2:
        print("usage: elab_log.py LOG")
        return 1
    path = argv[1]
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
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
    print(f"elab: {path}: {counts['Error']} errors, {counts['Warning']} warnings, "
          f"{counts['Note']} notes, {len(failures)} failing")
    for failure in failures:
        print(f"elab: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
