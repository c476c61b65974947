#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test or its equivalence proof."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

COPY = ["Makefile", "rtl", "dv", "tools"]


def load_table(path):
    lines = Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def share_inputs(test, inputs, work):
    """Link the generated inputs of a test from another build into the copy's build.

    The links keep the time of each file and the copy keeps the time of its sources, so
    that the copy's make finds the inputs up to date. A run writes its log beside the
    case files, so the log is left out and each copy writes its own.
    """
    if test.startswith("unit-"):
        unit = test[len("unit-"):]
        pairs = [(f"unit/{unit}/vectors", True), (f"unit/{unit}/vectors.status", False)]
    elif test.startswith("top-"):
        pairs = [(f"top/{test[len('top-'):]}", True)]
    else:
        return
    for name, is_dir in pairs:
        source = inputs / name
        if not source.exists():
            return
    for name, is_dir in pairs:
        source, target = inputs / name, work / "build" / name
        target.parent.mkdir(parents=True, exist_ok=True)
        if is_dir:
            shutil.copytree(source, target, copy_function=os.link, ignore=shutil.ignore_patterns("sim.log"))
        else:
            os.link(source, target)


def run_one(row, build, proof=None, inputs=None):
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY:
        source = Path(item)
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__", ".pytest_cache"))
        else:
            shutil.copy(source, work / item)

    # Apply the fault to the copy only
    target = work / row["file"]
    if not target.is_file():
        return "gone"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    if proof:
        return prove(work, proof)

    if inputs:
        share_inputs(row["test"], inputs, work)

    # Name the copy's own build folder, because a BUILD given to the make above reaches
    # this one through MAKEFLAGS. The first error ends the test, which is then failed.
    result = work / "build" / "results" / row["test"]
    subprocess.run(["make", "--no-print-directory", "BUILD=build", "SIM_STOP_AT_ERROR=1",
                    f"build/results/{row['test']}"],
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


def prove(work, proof):
    """Prove the mutant copy equal to the original RTL, which goes under gold/ beside it."""
    shutil.copytree("rtl", work / "gold" / "rtl", ignore=shutil.ignore_patterns("__pycache__"))
    print(f"mutants: proving {work.name} equivalent with {proof}", flush=True)
    try:
        result = subprocess.run(["eqy", "-f", "-j", "1", "-d", "eqy", proof],
                                cwd=work, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    (work / "eqy.log").write_text(result.stdout + result.stderr)

    # Count the mutant as handled only when eqy reports PASS
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent"
    return "not proved"


def describe(row, outcome):
    return (f"{row['id']} {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}' "
            f"[{row['test']}]: {outcome}")


def run_alone(row, build, proof=None, inputs=None):
    """Run one mutant and keep its outcome beside its copy, for a later report."""
    record = build / f"{row['id']}.outcome"
    record.unlink(missing_ok=True)
    outcome = run_one(row, build, proof, inputs)
    record.write_text(outcome + "\n")
    print(describe(row, outcome), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv",
                        help="mutants that are proved equivalent instead of run against their test")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--one", metavar="ID", help="run this mutant alone and record its outcome")
    parser.add_argument("--inputs", type=Path, metavar="BUILD",
                        help="build whose generated vectors and case folders the copies take")
    parser.add_argument("--report", action="store_true",
                        help="report the recorded outcomes of every mutant instead of running them")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = load_table(args.table)
    if args.one:
        rows = [row for row in rows if row["id"] == args.one]
        if len(rows) != 1:
            print(f"mutants: {args.one} is not one row of {args.table}")
            return 1
    elif args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"mutants: no mutant to run in {args.table}")
        return 1
    waived = set()
    if Path(args.waivers).exists():
        waived = {line.split("\t")[0] for line in Path(args.waivers).read_text().splitlines()[1:] if line.strip()}
    proofs = {}
    if Path(args.equivalent).exists():
        proofs = {entry["id"]: entry["proof"] for entry in load_table(args.equivalent)}

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    if args.one:
        run_alone(rows[0], build, proofs.get(rows[0]["id"]), args.inputs)
        return 0

    outcomes = {}
    if args.report:
        # A mutant without a recorded outcome did not run to its end
        for row in rows:
            record = build / f"{row['id']}.outcome"
            outcome = record.read_text().strip() if record.exists() else "no outcome"
            outcomes[row["id"]] = outcome
            print(describe(row, outcome), flush=True)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(run_one, row, build, proofs.get(row["id"])): row for row in rows}
            for future in concurrent.futures.as_completed(futures):
                row = futures[future]
                outcome = future.result()
                outcomes[row["id"]] = outcome
                print(describe(row, outcome), flush=True)

    killed = sum(1 for o in outcomes.values() if o == "killed")
    equivalent = sum(1 for o in outcomes.values() if o == "equivalent")
    bad = [i for i, o in outcomes.items() if o not in ("killed", "equivalent") and i not in waived]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 are allowed")
        return 1
    print(f"mutants: {killed} killed and {equivalent} proved equivalent of {len(outcomes)}, "
          f"{len(bad)} not killed, not proved and not waived")
    print(f"mutants: {killed + equivalent} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
