#!/usr/bin/env python3
"""Cycles per block of two builds from their simulation logs, and their ratio against a limit."""

import argparse
import re
import sys

PERF = re.compile(r"^PERF cycles_per_block=(\d+)\b")
PASS = re.compile(r"^PASS \S+$")


def cycles_per_block(path):
    """Measured cycles per block of a passing run, or an error text."""
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return None, f"cannot read {path}: {error.strerror}"
    figures = [int(match.group(1)) for match in map(PERF.match, lines) if match]
    if not any(PASS.match(line) for line in lines):
        return None, f"{path}: the run did not pass"
    if len(figures) != 1:
        return None, f"{path}: {len(figures)} PERF lines, expected one"
    return figures[0], None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("fast_log", help="log of the build that must be faster")
    parser.add_argument("slow_log", help="log of the reference build")
    parser.add_argument("--max", type=float, required=True, help="largest allowed ratio")
    parser.add_argument("--name", default="perf ratio")
    args = parser.parse_args()

    # Read both figures; a missing one fails the check
    fast, error = cycles_per_block(args.fast_log)
    if error is None:
        slow, error = cycles_per_block(args.slow_log)
    if error is not None:
        print(f"{args.name}: {error}")
        print(f"FAIL {args.name}")
        return 1
    print(f"{args.name}: {fast} cycles per block against {slow}")
    if slow == 0:
        print(f"{args.name}: the reference build reports 0 cycles per block")
        print(f"FAIL {args.name}")
        return 1

    # Compare the ratio with the limit
    ratio = fast / slow
    verdict = "PASS" if ratio <= args.max else "FAIL"
    print(f"PERF_RATIO ratio={ratio:.3f} max={args.max:.2f}")
    print(f"{verdict} {args.name}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
