#!/usr/bin/env python3
"""Segments and expected drain of the ym_rrec unit test.

Soft values come from the reference model's rate recovery. The last segment
that holds a kernel index comes from the positions of the specification, so
the testbench can check the kernel-first drain against the rule and not
against the design.
"""

import argparse
import os
import random
import sys
from types import SimpleNamespace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
from ym_model.ratematch import accumulate, positions, segment_order  # noqa: E402

Z_LIST = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a * 2**j <= 384})
RV_N = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}
SEGMENT = 64


def hexword(lanes):
    v = 0
    for lane, x in enumerate(lanes):
        v |= (int(x) & 0xFF) << (8 * lane)
    return f"{v:0128x}"


class Writer:
    def __init__(self, rng, fh):
        self.rng = rng
        self.fh = fh
        self.count = 0
        self.early = 0

    def block(self, bg2, zc, fillers, ncb_cut, rv, qm, rows, pause, mag=127):
        """One code block; pause idles the stream after the last kernel segment."""
        kb = 10 if bg2 else 22
        kp = kb * zc - fillers
        k = kb * zc
        n = (50 if bg2 else 66) * zc
        ncb = n - ncb_cut
        k0 = (RV_N[bg2][rv] * ncb // n) * zc
        e = qm * rows
        p = SimpleNamespace(k0=k0, Ncb=ncb, filler_lo=kp - 2 * zc, filler_hi=k - 2 * zc)
        pos = positions(p, e)
        y = np.array([self.rng.randint(-mag, mag) for _ in range(e)], dtype=np.int32)
        order = segment_order(e, qm)
        soft = accumulate(ncb, pos[order], y[order])
        nf = max(0, min(k - 2 * zc, ncb) - (kp - 2 * zc))
        kfinal = int(k0 == 0 and e <= ncb - nf)

        # Segments in emission order: round first, then row
        kern_cols = 12 if bg2 else 24
        segs = []
        for s in range(0, rows, SEGMENT):
            for j in range(qm):
                first = j * rows + s
                count = min(SEGMENT, rows - s)
                lanes = [int(y[first + i]) for i in range(count)] + [0] * (SEGMENT - count)
                in_kernel = any(pos[first + i] < kern_cols * zc for i in range(count))
                segs.append((first, count, lanes, in_kernel))
        kseg = max((i for i, sg in enumerate(segs) if sg[3]), default=-1) if kfinal else -1

        # Drained words: every kernel column and every received column
        ncols = 50 if bg2 else 66
        rx = 0
        for q in np.unique(pos // zc).tolist():
            rx |= 1 << int(q)
        cols = [c for c in range(ncols) if c < kern_cols or (rx >> c) & 1]
        nw = (zc + 63) // 64
        words = []
        for ci, c in enumerate(cols):
            for w in range(nw):
                lanes = []
                for lane in range(64):
                    off = 64 * w + lane
                    q = c * zc + off
                    lanes.append(int(soft[q]) if off < zc and q < ncb else 0)
                words.append((c, w, int(w == nw - 1), int(w == nw - 1 and ci == len(cols) - 1), lanes))

        cb_idx = self.count % 256
        pause_after = kseg if kfinal else (len(segs) // 2 if pause else -1)
        early = int(bool(kfinal and pause and kseg + 1 < len(segs)))
        self.early += early
        self.fh.write(f"C {cb_idx} {bg2} {zc} {kp} {ncb} {k0} {e}\n")
        self.fh.write(f"X {rx:017x} {kfinal} {len(words)} {kern_cols * nw} {kseg} {pause_after} "
                      f"{pause} {early}\n")
        for i, (first, count, lanes, _) in enumerate(segs):
            self.fh.write(f"S {first} {count} {int(i == len(segs) - 1)} {hexword(lanes)}\n")
        for c, w, cl, bl, lanes in words:
            self.fh.write(f"W {c} {w} {cl} {bl} {hexword(lanes)}\n")
        self.count += 1
        return kfinal


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=3)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "vectors.txt"), "w") as fh:
        wr = Writer(rng, fh)

        # Kernel-final blocks whose rows pass the kernel end early: qm 1 and 2 at
        # low rate, then the throughput block, where the kernel ends late
        assert wr.block(0, 64, 37, 0, 0, 1, 3000, 400)
        assert wr.block(1, 208, 100, 0, 0, 2, 2000, 400)
        assert wr.block(0, 384, 0, 0, 0, 2, 6000, 400)
        assert wr.block(0, 15, 9, 0, 0, 2, 400, 300)
        assert wr.block(1, 2, 3, 0, 0, 1, 90, 200)
        assert wr.block(0, 384, 384, 0, 0, 8, 1200, 0)
        assert wr.block(0, 384, 0, 0, 0, 8, 1200, 300)
        print("kernel-final blocks written", flush=True)

        # Blocks that drain after the fill: k0 above 0 and a repetition wrap
        assert not wr.block(0, 64, 10, 0, 2, 1, 3000, 400)
        assert not wr.block(1, 96, 0, 0, 0, 2, 5000, 400)
        assert not wr.block(0, 13, 5, 0, 3, 4, 300, 300)
        print("fill-then-drain blocks written", flush=True)

        # A kernel that ends at Ncb, and a block that never leaves the kernel
        assert wr.block(0, 64, 20, 66 * 64 - 23 * 64 - 5, 0, 1, 1200, 300)
        assert wr.block(1, 128, 40, 0, 0, 2, 500, 300)
        print("short-buffer blocks written", flush=True)

        # Random blocks, half of them with a pause
        for _ in range(40):
            bg2 = rng.randint(0, 1)
            zc = rng.choice(Z_LIST)
            kb = 10 if bg2 else 22
            fillers = rng.randint(0, (kb - 2) * zc - 1) if rng.random() < 0.7 else 0
            qm = rng.choice((1, 2, 4, 6, 8))
            n = (50 if bg2 else 66) * zc
            rows = rng.randint(1, max(1, min(3 * n, 8000) // qm))
            rv = rng.choice((0, 0, 0, 1, 2, 3))
            cut = rng.randint(0, n - (kb - 2) * zc) if rng.random() < 0.3 else 0
            wr.block(bg2, zc, fillers, cut, rv, qm, rows, rng.choice((0, 250)))
        print(f"{wr.count} blocks written, {wr.early} with a kernel-first pause", flush=True)


if __name__ == "__main__":
    main()
