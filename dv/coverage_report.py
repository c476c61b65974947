#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the testbench's cover bins from Verilator coverage files."""

import argparse
import collections
import fnmatch
import os
import re
import sys

RTL_PREFIX = "rtl/"
RETURN = re.compile(r"\breturn\b")
EXCLUDED_PREFIXES = ("rtl/lib/macros/",)
KINDS = ("line", "branch", "all")


def parse_lines(text):
    """Source lines of an S field such as 37,39-41."""
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


POINT = re.compile(r"C '(.*)' (\d+)")


def read_points(path):
    """Points of one coverage file as (fields, count); any other line is an error."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.fullmatch(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line '{line[:60]}'")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            points.append((fields, int(match.group(2))))
    return points


def in_scope(path):
    return path.startswith(RTL_PREFIX) and not path.startswith(EXCLUDED_PREFIXES)


class Waiver:
    def __init__(self, where, kind, text, reason, origin):
        match = re.fullmatch(r"([^:\s]+):(\d+)(?:-(\d+))?", where)
        if not match:
            raise ValueError(f"{origin}: location must be FILE:LINE or FILE:FIRST-LAST")
        if kind not in KINDS:
            raise ValueError(f"{origin}: kind must be one of {', '.join(KINDS)}")
        if len(reason.split()) < 3:
            raise ValueError(f"{origin}: a waiver needs a written reason")
        self.path = match.group(1)
        self.first = int(match.group(2))
        self.last = int(match.group(3) or match.group(2))
        self.kind = kind
        self.text = " ".join(text.split())
        self.reason = reason
        self.origin = origin
        self.used = 0

    def covers(self, path, line, kind):
        return (path == self.path and self.first <= line <= self.last
                and self.kind in (kind, "all"))


def read_waivers(path):
    waivers = []
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 4:
                raise ValueError(f"{path}:{number}: expected FILE:LINES | KIND | TEXT | REASON")
            waivers.append(Waiver(*parts, origin=f"{path}:{number}"))
    return waivers


def check_waiver_text(waivers, sources):
    """Fail a waiver whose first line no longer holds its text, so it never drifts."""
    errors = []
    for waiver in waivers:
        lines = sources.get(waiver.path)
        if lines is None or waiver.last > len(lines):
            errors.append(f"{waiver.origin}: {waiver.path}:{waiver.first} does not exist")
            continue
        found = " ".join(lines[waiver.first - 1].split())
        if waiver.text not in found:
            errors.append(f"{waiver.origin}: line {waiver.first} reads '{found}', "
                          f"not '{waiver.text}'")
    return errors


def load_sources(paths):
    sources = {}
    for path in paths:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                sources[path] = handle.read().split("\n")
        except OSError:
            sources[path] = None
    return sources


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(points, waivers, out_dir, suffix=""):

    # Sum each point over parameterizations and instances, so a line or branch
    # is covered when any instance ran it; files outside rtl/ and the macro
    # models are left out
    branches = collections.Counter()
    branch_lines = {}
    line_hits = collections.defaultdict(int)
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if not in_scope(path) or kind not in ("line", "branch"):
            continue
        if kind == "branch":
            key = (path, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[key] += count
            branch_lines[key] = parse_lines(fields.get("S", "")) or {key[1]}
        for line in parse_lines(fields.get("S", "")):
            line_hits[(path, line)] = max(line_hits[(path, line)], count)

    files = sorted({key[0] for key in branches} | {key[0] for key in line_hits})
    sources = load_sources(files)

    # Apply waivers
    def waived(path, line, kind):
        for waiver in waivers:
            if waiver.covers(path, line, kind):
                waiver.used += 1
                return True
        return False

    stats = {path: {"lines": [0, 0], "branches": [0, 0], "waived": 0} for path in files}
    missed_lines = collections.defaultdict(list)
    missed_branches = collections.defaultdict(list)
    for (path, line), count in sorted(line_hits.items()):
        if waived(path, line, "line"):
            stats[path]["waived"] += 1
            continue
        stats[path]["lines"][1] += 1
        if count:
            stats[path]["lines"][0] += 1
        else:
            missed_lines[path].append(line)
    for (path, line, column, label), count in sorted(branches.items()):
        if waived(path, line, "branch"):
            stats[path]["waived"] += 1
            continue
        stats[path]["branches"][1] += 1
        if count:
            stats[path]["branches"][0] += 1
        else:
            missed_branches[path].append((line, label, branch_lines[(path, line, column, label)]))

    # Group files by directory
    groups = collections.OrderedDict()
    for path in files:
        groups.setdefault(os.path.dirname(path), []).append(path)

    def add(total, part):
        for name in ("lines", "branches"):
            total[name][0] += part[name][0]
            total[name][1] += part[name][1]
        total["waived"] += part["waived"]

    def row(name, entry):
        lines, branches_ = entry["lines"], entry["branches"]
        return (f"{name:<34} {percent(*lines):6.1f}% {lines[0]:>5}/{lines[1]:<5} "
                f"{percent(*branches_):6.1f}% {branches_[0]:>5}/{branches_[1]:<5} "
                f"{entry['waived']:>4}")

    header = f"{'unit':<34} {'lines':>20} {'branches':>20} {'waived':>5}"
    report = [header]
    total = {"lines": [0, 0], "branches": [0, 0], "waived": 0}
    for directory, members in groups.items():
        group = {"lines": [0, 0], "branches": [0, 0], "waived": 0}
        for path in members:
            add(group, stats[path])
        add(total, group)
        report.append(row(directory + "/", group))
        for path in members:
            report.append(row("  " + os.path.basename(path), stats[path]))
    report.append(row("total", total))

    # List every missed line and branch with its source text. Verilator never
    # counts a branch or case item that ends in a return, so such a point is
    # marked: it reads zero whether or not it ran.
    detail = []
    unknown = {"line": 0, "branch": 0}

    def text_of(lines, line):
        return lines[line - 1].strip() if 0 < line <= len(lines) else ""

    def ends_in_return(lines, body):
        return any(RETURN.search(text_of(lines, line)) for line in body)

    for path in files:
        lines = sources.get(path) or []
        if not missed_lines[path] and not missed_branches[path]:
            continue
        detail.append(f"== {path}")
        for line in missed_lines[path]:
            mark = ""
            if ends_in_return(lines, [line]):
                mark = "(return, not countable) "
                unknown["line"] += 1
            detail.append(f"  line   {line:>5}  {mark}{text_of(lines, line)}")
        for line, label, body in missed_branches[path]:
            mark = ""
            if label in ("if", "else") and ends_in_return(lines, body):
                mark = "(return, not countable) "
                unknown["branch"] += 1
            detail.append(f"  branch {line:>5}  [{label}] {mark}{text_of(lines, line)}")

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, f"summary{suffix}.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(out_dir, f"missed{suffix}.txt"), "w") as handle:
        handle.write("\n".join(detail) + "\n")
    return report, total, unknown


def testplan_section(path, title):
    """Lines of the section of an RST file with the given title, without its heading."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    for index, line in enumerate(lines[:-1]):
        underline = lines[index + 1]
        if (line.strip() == title and underline and len(set(underline)) == 1
                and underline[0] in "=-~^" and len(underline) >= len(title)):
            level = underline[0]
            body = []
            for next_index in range(index + 2, len(lines)):
                following = lines[next_index + 1] if next_index + 1 < len(lines) else ""
                if (following and len(set(following)) == 1 and following[0] in "=-~^"
                        and len(following) >= len(lines[next_index].strip()) > 0
                        and "=-~^".index(following[0]) <= "=-~^".index(level)):
                    break
                body.append(lines[next_index])
            return body
    raise ValueError(f"{path}: no section '{title}'")


def list_table(lines, first_header, origin):
    """Rows of the list-table whose first header cell is first_header."""
    tables = []
    inside = False
    for line in lines:
        stripped = line.strip()
        if stripped.startswith(".. list-table::"):
            tables.append([])
            inside = True
            continue
        if not inside or stripped.startswith(":"):
            continue
        if not stripped:
            continue
        if stripped.startswith("* - "):
            tables[-1].append([stripped[4:]])
        elif stripped.startswith("- ") and tables[-1]:
            tables[-1][-1].append(stripped[2:])
        elif tables[-1] and line.startswith("       "):
            tables[-1][-1][-1] += " " + stripped
        elif not line.startswith(" "):
            inside = False
        else:
            raise ValueError(f"{origin}: unparsed table line '{stripped}'")
    for rows in tables:
        if rows and rows[0][0].strip() == first_header:
            return rows
    raise ValueError(f"{origin}: no list-table headed '{first_header}'")


def literal(cell, origin):
    match = re.fullmatch(r"``([^`]+)``", cell.strip())
    if not match:
        raise ValueError(f"{origin}: expected a ``name``, found '{cell}'")
    return match.group(1)


def read_cover_plan(path):
    """Covergroups of the cover-point table, and the bins listed as not reached."""
    rows = list_table(testplan_section(path, "Cover points"), "Cover point",
                      f"{path} Cover points")
    groups = set()
    for row in rows[1:]:
        if len(row) != 3:
            raise ValueError(f"{path}: cover-point row '{row[0]}' needs three cells")
        for name in row[2].split(","):
            groups.add(literal(name, f"{path} cover point '{row[0]}'"))

    def listed(title):
        entries = []
        rows = list_table(testplan_section(path, title), "Bin", f"{path} {title}")
        for row in rows[1:]:
            if len(row) != 2:
                raise ValueError(f"{path}: row '{row[0]}' of {title} needs two cells")
            pattern = literal(row[0], f"{path} {title}")
            if len(row[1].split()) < 3:
                raise ValueError(f"{path}: bin {pattern} needs a written reason")
            entries.append([pattern, row[1], 0])
        return entries

    return groups, listed("Bins not reached"), listed("Bins left out")


def check_bins(points, plan_path, out_dir):
    """Count covergroup bins; a bin never hit must be listed with its reason."""
    groups, exclusions, left_out = read_cover_plan(plan_path)
    bins = collections.Counter()
    ignored = set()
    for fields, count in points:
        if fields.get("t") == "covergroup":
            if "h" not in fields:
                raise ValueError(f"covergroup point without a name: {fields}")
            if fields.get("bin_type") in ("ignore", "illegal"):
                ignored.add(fields["h"])
                continue
            bins[fields["h"]] += count
    errors = []

    # Bins that the cover groups leave out must be the ones the test plan gives reasons for
    for name in sorted(ignored):
        for entry in left_out:
            if fnmatch.fnmatchcase(name, entry[0]):
                entry[2] += 1
                break
        else:
            errors.append(f"bin {name} is left out of its cover group but not listed in the test plan")
    for pattern, _, used in left_out:
        if not used:
            errors.append(f"bin {pattern} is listed as left out but its cover group has no such bin")
        else:
            print(f"coverage: left out of the cover groups: {pattern} ({used} bins)")
    seen_groups = {name.split(".", 1)[0] for name in bins}
    for group in sorted(groups - seen_groups):
        errors.append(f"covergroup {group} of the test plan has no bin in the coverage data")
    for group in sorted(seen_groups - groups):
        errors.append(f"covergroup {group} is missing from the test plan's cover-point table")

    hit = sum(1 for count in bins.values() if count)
    excused = []
    missed = []
    for name in sorted(bins):
        if bins[name]:
            continue
        for exclusion in exclusions:
            if fnmatch.fnmatchcase(name, exclusion[0]):
                exclusion[2] += 1
                excused.append((name, exclusion[1]))
                break
        else:
            missed.append(name)
    for pattern, _, used in exclusions:
        if not used:
            errors.append(f"listed bin {pattern} matches no bin that was missed")
        else:
            print(f"coverage: listed in the test plan: {pattern} ({used} bins)")
    for name in missed:
        errors.append(f"bin {name} never hit and not listed in the test plan")

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "bins.txt"), "w") as handle:
        for name in sorted(bins):
            handle.write(f"{bins[name]:>10}  {name}\n")
    return len(bins), hit, len(excused), len(ignored), errors


def run_table(status_dir):
    rows = []
    if not os.path.isdir(status_dir):
        return rows
    for entry in sorted(os.listdir(status_dir)):
        if entry.endswith(".status"):
            with open(os.path.join(status_dir, entry)) as handle:
                status = handle.read().strip()
            # A case that its builds key leaves out of this build did not run
            if status != "skip":
                rows.append((entry[: -len(".status")], status))
    return rows


def named_paths(values, origin):
    """NAME=PATH arguments as (name, path) pairs; a bare PATH belongs to the default build."""
    pairs = []
    for value in values:
        name, _, path = value.rpartition("=")
        name = name or "default"
        if not path:
            raise ValueError(f"{origin}: '{value}' names no file")
        if name in (known for known, _ in pairs):
            raise ValueError(f"{origin}: build {name} given twice")
        pairs.append((name, path))
    return pairs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    report = sub.add_parser("report", help="summarize the merged coverage file of each build")
    report.add_argument("dat", nargs="+", help="BUILD=FILE, or FILE for the default build")
    report.add_argument("--waivers", default="dv/coverage_waivers.txt")
    report.add_argument("--out", default="build/coverage")
    report.add_argument("--runs", action="append", default=[],
                        help="BUILD=DIR, a folder of <run>.status files")
    report.add_argument("--min", type=float, default=90.0)
    report.add_argument("--testplan", default="doc/testplan.rst")
    args = parser.parse_args()

    try:
        builds = named_paths(args.dat, "coverage file")
        run_dirs = named_paths(args.runs, "--runs")
        waivers = read_waivers(args.waivers)
    except ValueError as error:
        print(f"coverage: {error}")
        return 1
    for name, path in builds:
        if not os.path.exists(path):
            print(f"coverage: {path} of the {name} build is missing")
            return 1

    # Show the runs, failing ones included
    runs = [(f"{name} {run}", status) for name, folder in run_dirs
            for run, status in run_table(folder)]
    failed = [name for name, status in runs if status != "pass"]
    for name, status in runs:
        if status != "pass":
            print(f"coverage: run {name} {status.upper()} (its coverage is counted)")
    if runs:
        print(f"coverage: {len(runs) - len(failed)} runs passed, {len(failed)} failed")

    # Lines and branches of each build against the same waivers
    all_points = []
    figures = []
    failing = False
    for name, path in builds:
        try:
            points = read_points(path)
        except (OSError, ValueError) as error:
            print(f"coverage: {error}")
            return 1
        all_points.extend(points)
        suffix = "" if name == "default" else f"-{name}"
        lines, total, unknown = summarize(points, waivers, args.out, suffix)
        print(f"coverage: {name} build")
        print("\n".join(lines))
        print(f"coverage: {name} build, {unknown['line']} lines and {unknown['branch']} branches "
              "end in a return, which Verilator never counts; they stay in the totals as missed")
        print(f"coverage: missed lines and branches in "
              f"{os.path.join(args.out, f'missed{suffix}.txt')}")
        if not total["lines"][1] or not total["branches"][1]:
            print(f"coverage: no RTL coverage point found in the {name} build")
            return 1
        line_pct = percent(*total["lines"])
        branch_pct = percent(*total["branches"])
        failing |= line_pct < args.min or branch_pct < args.min
        figures.append((name, total, line_pct, branch_pct))

    # A waiver must still hold its text and apply in at least one build
    errors = check_waiver_text(waivers, load_sources([waiver.path for waiver in waivers]))
    for waiver in waivers:
        if waiver.used == 0:
            errors.append(f"{waiver.origin}: waiver matches no coverage point")
    for error in errors:
        print(f"coverage: waiver error: {error}")

    # Cover bins of the testbench against the test plan, over the runs of every build
    try:
        bin_total, bin_hit, bin_listed, bin_left_out, bin_errors = check_bins(
            all_points, args.testplan, args.out)
    except (OSError, ValueError) as error:
        print(f"coverage: cover bins: {error}")
        return 1
    for error in bin_errors:
        print(f"coverage: cover bins: {error}")
    print(f"coverage: bins {bin_hit} of {bin_total} hit, {bin_listed} not hit and listed "
          f"in the test plan, {bin_left_out} left out of their cover groups "
          f"(counts in {os.path.join(args.out, 'bins.txt')})")
    if not bin_total:
        print("coverage: no covergroup bin found")
        return 1

    print(f"coverage: {'build':<10} {'lines':<21} branches")
    for name, total, line_pct, branch_pct in figures:
        lines, branches = total["lines"], total["branches"]
        print(f"coverage: {name:<10} {line_pct:5.1f}% {lines[0]:>6}/{lines[1]:<6} "
              f"{branch_pct:5.1f}% {branches[0]:>6}/{branches[1]}")
    if errors or bin_errors or failing:
        print(f"coverage: FAIL (minimum {args.min:.1f}% each in every build, waivers must all "
              "apply, every bin hit or listed)")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
