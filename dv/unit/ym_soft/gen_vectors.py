#!/usr/bin/env python3
"""Drains and expected soft streams of the ym_soft unit test.

Every block gets a random soft image of its circular buffer. The export
order comes from py3gpp's rate matching, run on an image of position
indices with the filler positions at -1; its output gathers the expected
bytes from the soft image. Soft values never pass through py3gpp, because it
takes -1 as a filler.
"""

import argparse
import os
import random

import numpy as np
from py3gpp.nrRateMatchLDPC import _rateMatch

Z_MAX = 384
Z_LIST = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a * 2**j <= 384})
RV_N = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}


class Block:
    def __init__(self, rng, bg2, zc, fillers, ncb, rv, e, qm, extra_cols=0):
        self.bg2 = bg2
        self.zc = zc
        kb = 10 if bg2 else 22
        self.k = kb * zc
        self.kprime = self.k - fillers
        self.n = (50 if bg2 else 66) * zc
        self.ncb = ncb if ncb else self.n
        assert self.k < self.ncb <= self.n
        self.k0 = (RV_N[bg2][rv] * self.ncb // self.n) * zc
        self.e = e
        self.qm = qm
        assert e % qm == 0 and e > 0

        # Export order from py3gpp on an index image
        image = np.arange(self.ncb, dtype=np.int64)
        lo, hi = self.kprime - 2 * zc, min(self.k - 2 * zc, self.ncb)
        image[lo:hi] = -1
        order = np.asarray(_rateMatch(image, e, self.k0, self.ncb, qm), dtype=np.int64)
        assert len(order) == e and np.all(order >= 0) and np.all(order < self.ncb)
        self.order = order

        # Soft image of every position of the graph; drained columns hold it
        self.soft = np.array([rng.randint(-127, 127) for _ in range(self.n)], dtype=np.int64)
        kernel_cols = 12 if bg2 else 24
        ncols = 50 if bg2 else 66
        received = set((order // zc).tolist())
        ext = [c for c in range(kernel_cols, ncols) if c in received]
        spare = [c for c in range(kernel_cols, ncols) if c not in received]
        ext += rng.sample(spare, min(extra_cols, len(spare)))
        self.cols = list(range(kernel_cols)) + sorted(ext)
        self.expect = self.soft[order]


def hexlanes(values, lanes):
    v = 0
    for lane, x in enumerate(values):
        v |= (int(x) & 0xFF) << (8 * lane)
    return f"{v:0{lanes * 2}x}"


class Writer:
    def __init__(self, rng, fh):
        self.rng = rng
        self.fh = fh
        self.tag = 1
        self.addr = 0x10_0000
        self.stats = {"tests": 0, "tbs": 0, "blocks": 0}

    def test(self, name, jobs, aw=100, w=100, b_lat=4, gap=0, err_burst=-1, srst_beats=-1,
             done=100, dec_max=20, cores=(0,), plain=0):
        """jobs: list of lists of Block; blocks go to cores in dispatch order."""
        fh = self.fh
        fh.write(f"T {name} {aw} {w} {b_lat} {gap} {err_burst} {srst_beats} {done} {dec_max}\n")
        self.stats["tests"] += 1
        for ji, blocks in enumerate(jobs):
            g = sum(b.e for b in blocks)
            qm = blocks[0].qm
            cut = int(srst_beats >= 0 and ji == 0)
            # Soft addresses: 64-byte aligned, some not on a 1 KB boundary
            self.addr += 0x400 * self.rng.randint(1, 3) + 64 * self.rng.randint(0, 15)
            addr = self.addr
            self.addr += (g + 63) // 64 * 64
            fh.write(f"J {self.tag} {addr:x} {g} {qm} {len(blocks)} {cut}\n")
            stream = np.concatenate([b.expect for b in blocks])
            for beat in range(0, g, 64):
                fh.write("X " + hexlanes(stream[beat:beat + 64], 64) + "\n")
            self.stats["tbs"] += 1
            for r, b in enumerate(blocks):
                # A plain block now and then between soft blocks
                for _ in range(plain):
                    if self.rng.random() < 0.5:
                        core = self.rng.choice(cores)
                        fh.write(f"B {core} 0 0 0 0 0 0 0 0 0 0 0\n")
                core = cores[(self.stats["blocks"]) % len(cores)]
                fh.write(f"B {core} 1 {b.bg2} {b.zc} {b.kprime} {b.ncb} {b.k0} {b.e} {r} "
                         f"{int(r == len(blocks) - 1)} {len(b.cols)} {self.tag}\n")
                for c in b.cols:
                    lanes = b.soft[c * b.zc:(c + 1) * b.zc]
                    fh.write(f"K {c + 2} " + hexlanes(lanes, Z_MAX) + "\n")
                self.stats["blocks"] += 1
            self.tag += 1
        fh.write("E\n")


def rand_e(rng, qm, lo, hi, odd=True):
    """E as a multiple of qm; with odd, E / qm is odd so that rows end mid-round."""
    e = qm * rng.randint(lo // qm, hi // qm)
    if odd and (e // qm) % 2 == 0:
        e += qm
    return e


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=7)
    args = ap.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    rng = random.Random(args.seed)
    path = os.path.join(args.out_dir, "ym_soft_vectors.txt")
    with open(path, "w") as fh:
        wr = Writer(rng, fh)

        # Throughput case: BG1 Zc 384 E 9600 Qm 8, rv0, back to back
        print("gen: throughput case")
        jobs = [[Block(rng, 0, 384, 0, 0, 0, 9600, 8) for _ in range(4)]]
        wr.test("throughput", jobs, b_lat=2, gap=0, dec_max=1)

        # Packing across columns and gaps, unaligned lifting sizes, extra extension columns
        print("gen: packing and gaps")
        jobs = []
        for zc in (352, 208, 240, 15, 2, 36, 88, 384, 7, 104):
            bg2 = rng.randint(0, 1)
            qm = rng.choice((1, 2, 4, 6, 8))
            n = (50 if bg2 else 66) * zc
            e = rand_e(rng, qm, max(qm, n // 3), max(2 * qm, n - n // 4))
            jobs.append([Block(rng, bg2, zc, 0, 0, rng.randint(0, 3), e, qm, extra_cols=rng.randint(2, 9))])
        wr.test("pack_gaps", jobs, gap=40, dec_max=30)

        # Every Qm, blocks that end in mid-beat
        print("gen: every qm")
        jobs = []
        for qm in (1, 2, 4, 6, 8):
            zc = rng.choice((64, 96, 120, 176))
            blocks = [Block(rng, 0, zc, zc // 4, 0, 0, rand_e(rng, qm, 900, 3000), qm) for _ in range(3)]
            jobs.append(blocks)
        wr.test("qm_all", jobs, gap=10)

        # Filler cuts and the wrap at Ncb, k0 of every rv
        print("gen: fillers and wrap")
        jobs = []
        for rv in (1, 2, 3, 0):
            for bg2 in (0, 1):
                zc = rng.choice((26, 44, 72, 128))
                fillers = rng.randint(zc // 2, 3 * zc)
                n = (50 if bg2 else 66) * zc
                qm = rng.choice((2, 4, 6))
                e = rand_e(rng, qm, n // 2, n - fillers - qm)
                jobs.append([Block(rng, bg2, zc, fillers, 0, rv, e, qm, extra_cols=1)])
        wr.test("fillers_wrap", jobs, gap=20)

        # E above Ncb: light and heavy repetition; the row step exceeds the buffer
        print("gen: repetition")
        jobs = []
        jobs.append([Block(rng, 1, 2, 3, 0, 0, 1998, 1)])
        jobs.append([Block(rng, 1, 2, 0, 0, 2, 960, 6)])
        jobs.append([Block(rng, 0, 15, 5, 0, 1, 2984, 8)])
        jobs.append([Block(rng, 0, 36, 20, 0, 3, rand_e(rng, 4, 2600, 5000), 4),
                     Block(rng, 0, 36, 20, 0, 3, rand_e(rng, 4, 2600, 5000), 4)])
        jobs.append([Block(rng, 1, 5, 7, 0, 1, 4 * 250 + 2, 2)])
        wr.test("repeat", jobs, gap=15)

        # Limited-buffer Ncb, rv3 and others, with and without repetition
        print("gen: limited buffer")
        jobs = []
        for rv in (3, 3, 1, 2):
            bg2 = rng.randint(0, 1)
            zc = rng.choice((32, 56, 96, 160, 384))
            k = (10 if bg2 else 22) * zc
            n = (50 if bg2 else 66) * zc
            ncb = rng.randint(k + 2 * zc, n - zc)
            qm = rng.choice((1, 2, 4, 6, 8))
            e = rand_e(rng, qm, ncb // 3, ncb + ncb // 2)
            jobs.append([Block(rng, bg2, zc, rng.randint(0, zc), ncb, rv, e, qm)])
        wr.test("lbrm", jobs, gap=25)

        # Host backpressure on AW, W and B, blocks ending in mid-beat
        print("gen: host backpressure")
        jobs = []
        for _ in range(4):
            qm = rng.choice((2, 4, 6, 8))
            zc = rng.choice((64, 112, 192, 384))
            jobs.append([Block(rng, 0, zc, 0, 0, 0, rand_e(rng, qm, 1500, 6000), qm) for _ in range(3)])
        wr.test("backpressure", jobs, aw=30, w=45, b_lat=60, gap=10, done=40)

        # An error response on one burst of the second transport block
        print("gen: error response")
        jobs = []
        for _ in range(3):
            jobs.append([Block(rng, 1, 52, 0, 0, 0, rand_e(rng, 2, 800, 2400), 2) for _ in range(2)])
        wr.test("error", jobs, err_burst=5, aw=70, w=80, b_lat=10)

        # Two cores with out-of-order ends and plain blocks between soft ones
        print("gen: two cores")
        jobs = []
        for _ in range(4):
            qm = rng.choice((1, 4, 8))
            zc = rng.choice((48, 80, 144))
            jobs.append([Block(rng, 0, zc, 0, 0, 0, rand_e(rng, qm, 600, 2500), qm) for _ in range(3)])
        wr.test("two_cores", jobs, cores=(0, 1), gap=20, dec_max=400, plain=1, aw=80, w=80, b_lat=8)

        # Soft reset in mid-write, then a transport block from the first cycle after it
        print("gen: soft reset")
        jobs = [[Block(rng, 0, 384, 0, 0, 0, 9600, 8) for _ in range(3)],
                [Block(rng, 1, 40, 11, 0, 1, rand_e(rng, 6, 900, 1800), 6) for _ in range(2)]]
        wr.test("srst", jobs, srst_beats=40, w=60, b_lat=30, cores=(0, 1))

    print(f"gen: {wr.stats['tests']} tests, {wr.stats['tbs']} transport blocks, "
          f"{wr.stats['blocks']} code blocks in {path}")


if __name__ == "__main__":
    main()
