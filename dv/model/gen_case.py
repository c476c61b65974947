#!/usr/bin/env python3
"""Write the test vectors of one case: gen_case.py CASE.yaml OUTDIR."""

import argparse
import sys
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ym_model.case import generate  # noqa: E402


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=Path)
    parser.add_argument("outdir", type=Path)
    args = parser.parse_args(argv)
    case = yaml.safe_load(args.case.read_text())
    generate(case, args.case.stem, args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
