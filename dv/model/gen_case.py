#!/usr/bin/env python3
"""Write the test vectors of one case: gen_case.py [--build NAME] CASE.yaml OUTDIR."""

import argparse
import sys
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ym_model.case import BUILD_CONFIG, generate  # noqa: E402


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("outdir", type=Path)
    parser.add_argument("--build", choices=sorted(BUILD_CONFIG), default="default",
                        help="build of the design that runs the case")
    args = parser.parse_args(argv)
    case = yaml.safe_load(args.case.read_text())

    # Leave a marker instead of vectors when the case excludes this build
    builds = case.get("builds") or sorted(BUILD_CONFIG)
    if args.build not in builds:
        args.outdir.mkdir(parents=True, exist_ok=True)
        (args.outdir / "skipped").write_text(f"{args.build}\n")
        print(f"{args.case.stem}: not run in the {args.build} build")
        return 0
    generate(case, args.case.stem, args.outdir, build=args.build)
    return 0


if __name__ == "__main__":
    sys.exit(main())
