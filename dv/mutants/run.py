#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import shutil
import subprocess
import sys
from pathlib import Path

COPY = ["Makefile", "rtl", "dv", "tools"]


def load_table(path):
    lines = Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_one(row, build):
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY:
        source = Path(item)
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, work / item)

    # Apply the fault to the copy only
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    result = work / "build" / "results" / row["test"]
    subprocess.run(["make", "--no-print-directory", f"build/results/{row['test']}"],
                   cwd=work, capture_output=True, text=True, timeout=1800)
    if not result.exists():
        return "no result"
    if result.read_text().strip() == "pass":
        return "survived"

    # A build error is no kill: the log must show the run itself failing
    logs = list((work / "build").rglob("sim.log"))
    text = "".join(log.read_text(errors="replace") for log in logs)
    if "Time:" in text or "FAIL" in text or "watchdog" in text:
        return "killed"
    return "build error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = load_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = set()
    if Path(args.waivers).exists():
        waived = {line.split("\t")[0] for line in Path(args.waivers).read_text().splitlines()[1:] if line.strip()}

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, build): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            outcomes[row["id"]] = outcome
            print(f"{row['id']} {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}' "
                  f"[{row['test']}]: {outcome}", flush=True)

    killed = sum(1 for o in outcomes.values() if o == "killed")
    bad = [i for i, o in outcomes.items() if o != "killed" and i not in waived]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 are allowed")
        return 1
    print(f"mutants: {killed} killed of {len(outcomes)}, {len(bad)} not killed and not waived")
    print(f"mutants: {killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
