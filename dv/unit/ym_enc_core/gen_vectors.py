#!/usr/bin/env python3
"""Information columns and expected codeword words of the ym_enc_core unit test.

Every block gets random information bits with its fillers at the end, and
py3gpp encodes it. The expected codeword buffer holds the circular buffer
from position 0, fillers as 0, up to the end of the highest column that the
rate matcher reads. That column comes from a walk of E non-filler positions
from k0 with the wrap at Ncb.
"""

import argparse
import os
import random

import numpy as np
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode

LANES = 384
SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
RV_N = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}
INFO_COLS = {0: 22, 1: 10}
COLS = {0: 66, 1: 50}
WORD_BITS = 128


def set_of(zc):
    for ils, base in enumerate(SET_BASES):
        j = 0
        while base << j <= zc:
            if base << j == zc:
                return ils
            j += 1
    raise ValueError(f"{zc} is not a lifting size")


def sizes_of(ils, z_max):
    return [SET_BASES[ils] << j for j in range(8) if SET_BASES[ils] << j <= z_max]


def encode(bits, bg2, zc):
    """Circular buffer d (N bits, fillers -1) of one block.

    py3gpp 0.6.0 takes the shift set of BG2 from K = 10 Zc with the rule meant
    for B, so for Zc up to 64 it fails or picks another set. Those blocks go
    through py3gpp's row-by-row encoder with the set of Zc.
    """
    cbs = np.asarray(bits, dtype=np.int8).reshape(-1, 1)
    if not bg2 or zc > 64:
        return nrLDPCEncode(cbs, 2 if bg2 else 1)[:, 0].astype(int)
    filler = cbs[:, 0] == -1
    cbs = cbs.copy()
    cbs[filler, :] = 0
    bm = _load_basegraph(set_of(zc), 2)
    coded = _encode_thangaraj(bm, zc, cbs[:, 0]).astype(int)
    coded[np.r_[filler, np.zeros(len(coded) - len(filler), dtype=bool)]] = -1
    return coded[2 * zc:]


def last_read(ncb, k0, e, fill_lo, fill_hi):
    """Highest circular-buffer position that bit selection reads."""
    pos = k0
    count = 0
    highest = -1
    while count < e:
        if not fill_lo <= pos < fill_hi:
            count += 1
            highest = max(highest, pos)
        pos += 1
        if pos == ncb:
            pos = 0
            if count < e:
                return ncb - 1
    return highest


class Block:
    def __init__(self, rng, bg2, zc, fillers=0, ncb=0, rv=0, e=None, qm=2):
        self.bg2 = bg2
        self.zc = zc
        self.ils = set_of(zc)
        kb = INFO_COLS[bg2]
        self.k = kb * zc
        self.kprime = self.k - fillers
        self.n = COLS[bg2] * zc
        self.ncb = ncb if ncb else self.n
        assert self.k < self.ncb <= self.n
        self.k0 = (RV_N[bg2][rv] * self.ncb // self.n) * zc
        self.e = e if e else rng.randint(qm, 3 * self.n // 2)
        self.qm = qm

        bits = [rng.randint(0, 1) for _ in range(self.kprime)] + [-1] * fillers
        self.info = [0 if b < 0 else b for b in bits]
        d = encode(bits, bg2, zc)
        assert len(d) == self.n
        fill_lo, fill_hi = self.kprime - 2 * zc, self.k - 2 * zc
        assert all(d[fill_lo:fill_hi] == -1)
        d[fill_lo:fill_hi] = 0

        highest = last_read(self.ncb, self.k0, self.e, fill_lo, fill_hi)
        self.ncols = max(kb + 2, highest // zc + 1)
        self.d = d[:self.ncols * zc]

    def lines(self):
        out = [f"B {self.bg2} {self.zc} {self.ils} {self.kprime} {self.ncb} {self.k0} {self.e} "
               f"{self.qm} {self.ncols}"]
        kb = INFO_COLS[self.bg2]
        for col in range(kb):
            v = 0
            for lane, bit in enumerate(self.info[col * self.zc:(col + 1) * self.zc]):
                v |= bit << lane
            out.append(f"I {col} {v:0{LANES // 4}x}")
        words = (len(self.d) + WORD_BITS - 1) // WORD_BITS
        for w in range(words):
            v = 0
            for i, bit in enumerate(self.d[w * WORD_BITS:(w + 1) * WORD_BITS]):
                v |= int(bit) << i
            out.append(f"W {w} {v:032x}")
        return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=5)
    ap.add_argument("--z-max", type=int, default=384, help="largest lifting size of the build")
    args = ap.parse_args()
    z_max = args.z_max
    big = max(z for z in range(2, z_max + 1) if any(z == b << j for b in SET_BASES for j in range(8)))
    os.makedirs(args.out_dir, exist_ok=True)
    rng = random.Random(args.seed)
    tests = []

    def test(name, blocks, gap=0, ready=100, hold=0, read_gap=0, srst=-1, hold_min=0, srst_delays=(40, 40),
             srst_hold=0):
        tests.append((name, blocks, gap, ready, hold_min, hold, read_gap, srst, srst_delays, srst_hold))
        print(f"gen: {name}, {len(blocks)} blocks")

    # Throughput: BG1 Zc 384 E 9600 rv0, and every extension row with E = Ncb
    test("throughput", [Block(rng, 0, big, e=25 * big, qm=8) for _ in range(8)])
    test("all_ext", [Block(rng, 0, big, e=66 * big, qm=8) for _ in range(4)])

    # The same blocks with each side held for the rate matcher's 80 segment cycles
    test("throughput_rm80", tests[0][1], hold_min=80 - 38, hold=0)

    # Every graph and set, small and large Zc, fillers, rv and E, wrap included
    blocks = []
    for bg2 in (0, 1):
        for ils in range(8):
            sizes = sizes_of(ils, z_max)
            for zc in sorted({min(sizes), max(sizes), rng.choice(sizes)}):
                fillers = rng.choice((0, rng.randint(1, zc), rng.randint(zc, 3 * zc)))
                n = COLS[bg2] * zc
                e = rng.choice((rng.randint(1, n // 3), rng.randint(n // 3, n), rng.randint(n, 2 * n)))
                blocks.append(Block(rng, bg2, zc, fillers, 0, rng.randint(0, 3), e))
    rng.shuffle(blocks)
    test("sets", blocks, gap=20, ready=70, hold=10, read_gap=20)

    # Lifting sizes of the corner cases with fillers
    blocks = []
    for zc in (z for z in (2, 15, 208, 384) if z <= z_max):
        for bg2 in (0, 1):
            fillers = rng.randint(1, 2 * zc)
            blocks.append(Block(rng, bg2, zc, fillers, 0, rng.randint(0, 3)))
    test("corner_zc", blocks, gap=10, ready=80, hold=5, read_gap=10)

    # Selections that end inside the kernel, at a column edge and one past it
    blocks = []
    for zc in (z for z in (16, 104, 384) if z <= z_max):
        kb = INFO_COLS[0]
        blocks.append(Block(rng, 0, zc, 0, 0, 0, e=(kb - 2) * zc))
        blocks.append(Block(rng, 0, zc, 0, 0, 0, e=(kb + 2) * zc))
        blocks.append(Block(rng, 0, zc, 0, 0, 0, e=(kb + 2) * zc + 1))
        blocks.append(Block(rng, 1, zc, zc // 2, 0, 0, e=(INFO_COLS[1] + 3) * zc - zc // 2))
    test("edges", blocks)

    # Limited-buffer Ncb with rv3 and others, with and without repetition
    blocks = []
    for rv in (3, 3, 1, 2, 0):
        bg2 = rng.randint(0, 1)
        zc = rng.choice([z for z in (12, 32, 56, 96, 160, 384) if z <= z_max])
        k = INFO_COLS[bg2] * zc
        n = COLS[bg2] * zc
        ncb = rng.randint(k + 2 * zc, n - zc)
        blocks.append(Block(rng, bg2, zc, rng.randint(0, zc), ncb, rv, rng.randint(ncb // 3, 2 * ncb)))
    test("lbrm", blocks, gap=15, read_gap=15)

    # Backpressure of the rate matcher and slow information columns
    blocks = []
    for _ in range(8):
        zc = rng.choice([z for z in (14, 64, 88, 120, 240, 384) if z <= z_max])
        blocks.append(Block(rng, rng.randint(0, 1), zc, rng.randint(0, 40), 0, rng.randint(0, 3)))
    test("backpressure", blocks, gap=60, ready=20, hold=150, read_gap=50)

    # Soft reset in mid-encode, then blocks from the first cycle after it
    blocks = [Block(rng, 0, big, e=66 * big, qm=8) for _ in range(3)]
    blocks += [Block(rng, 1, zc, 7, 0, 1) for zc in (min(40, big), min(72, big))]
    test("srst", blocks, srst=1)

    # Soft reset at each cycle of an encode with every extension row, then a block with
    # extension rows from the first cycle after it
    zc = min(64, big)
    blocks = [Block(rng, 1, zc, e=50 * zc), Block(rng, 1, min(16, big), 5, 0, 0, e=20 * min(16, big))]
    test("srst_sweep", blocks, srst=0, srst_delays=(1, 180), srst_hold=1)

    path = os.path.join(args.out_dir, "ym_enc_core_vectors.txt")
    with open(path, "w") as fh:
        for name, blocks, gap, ready, hold_min, hold, read_gap, srst, (first, last), srst_hold in tests:
            fh.write(f"T {name} {len(blocks)} {gap} {ready} {hold_min} {hold} {read_gap} {srst} {first} {last} "
                     f"{srst_hold}\n")
            for b in blocks:
                fh.write("\n".join(b.lines()) + "\n")
        fh.write("E\n")
    print(f"gen: {len(tests)} tests, {sum(len(t[1]) for t in tests)} blocks in {path}")


if __name__ == "__main__":
    main()
