#!/usr/bin/env python3
"""Decoder unit vectors for the dual-issue build, the same as for single issue."""

import os
import runpy

# Run the single-issue generator with the same arguments
runpy.run_path(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "ym_dec", "gen_vectors.py"),
               run_name="__main__")
