#!/usr/bin/env python3
"""Codewords and expected output runs of the ym_enc_rm unit test.

Every code block gets a random circular buffer. Filler positions and the
positions past Ncb hold random bits too, so that a read of them shows up as
wrong output. The expected run of each transport block comes from py3gpp's
rate matching with the fillers at -1, through the public nrRateMatchLDPC
where it applies (full buffer, one layer), and through its per-block
function on the first Ncb positions otherwise. A small selection and
interleaving model written from TS 38.212 clauses 5.4.2.1, 5.4.2.2 and 5.5
must give the same bits before any vector is written.
"""

import argparse
import os
import random

import numpy as np
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC

Z_MAX = 384
CB_COLS = 66
SEG = 128
WORDS = CB_COLS * Z_MAX // SEG
RV_N = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}
MOD = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def model_block(d, e_len, k0, ncb, fill_lo, fill_hi, qm):
    """Bit selection from k0 with the filler range skipped, then the Qm interleaver."""
    sel = []
    j = 0
    while len(sel) < e_len:
        p = (k0 + j) % ncb
        if not fill_lo <= p < fill_hi:
            sel.append(d[p])
        j += 1
    rows = e_len // qm
    return [sel[(i % qm) * rows + i // qm] for i in range(e_len)]


def block_sizes(g, c, qm, nl):
    """E of every block of a transport block."""
    unit = qm * nl
    lo = unit * (g // (unit * c))
    hi = unit * -(-g // (unit * c))
    num_lo = c - (g // unit) % c
    return [lo if r < num_lo else hi for r in range(c)]


class Tb:
    """One transport block: geometry shared by its blocks, one codeword per block."""

    def __init__(self, rng, bg2, zc, fillers, c, g, qm, rv, ncb=0, nl=1):
        self.bg2 = bg2
        self.zc = zc
        self.qm = qm
        kb = 10 if bg2 else 22
        self.k = kb * zc
        self.kprime = self.k - fillers
        self.n = (50 if bg2 else 66) * zc
        self.ncb = ncb if ncb else self.n
        assert self.k < self.ncb <= self.n and self.kprime > 2 * zc
        self.k0 = (RV_N[bg2][rv] * self.ncb // self.n) * zc
        self.rv = rv
        self.g = g
        self.e = block_sizes(g, c, qm, nl)
        assert sum(self.e) == g and min(self.e) > 0
        fill_lo, fill_hi = self.kprime - 2 * zc, self.k - 2 * zc

        # Circular buffers with random bits everywhere, fillers -1 for py3gpp
        self.images = []
        cw = np.zeros((self.n, c), dtype=np.int64)
        for r in range(c):
            image = [rng.getrandbits(1) for _ in range(CB_COLS * Z_MAX)]
            self.images.append(image)
            d = np.array(image[:self.n], dtype=np.int64)
            d[fill_lo:fill_hi] = -1
            cw[:, r] = d

        # Expected run, from py3gpp and from the model
        if self.ncb == self.n and nl == 1:
            ref = np.asarray(nrRateMatchLDPC(cw, g, rv, MOD[qm], 1), dtype=np.int64)
        else:
            ref = np.concatenate([_rateMatch(cw[:self.ncb, r], self.e[r], self.k0, self.ncb, qm)
                                  for r in range(c)]).astype(np.int64)
        model = []
        for r in range(c):
            model += model_block(self.images[r], self.e[r], self.k0, self.ncb, fill_lo, fill_hi, qm)
        assert len(ref) == g and np.all(ref >= 0), "py3gpp selected a filler"
        assert list(ref) == model, "model and py3gpp disagree"
        self.bits = model


def hex_bits_lsb(bits):
    """Word with bit i = bits[i]."""
    v = 0
    for i, b in enumerate(bits):
        v |= b << i
    return f"{v:0{(len(bits) + 3) // 4}x}"


def run_bytes(bits):
    """Bytes of the run, first bit in the top bit of byte 0, unused bits zero."""
    out = bytearray((len(bits) + 7) // 8)
    for n, b in enumerate(bits):
        out[n // 8] |= b << (7 - n % 8)
    return bytes(out)


class Writer:
    def __init__(self, rng, fh):
        self.rng = rng
        self.fh = fh
        self.tag = 1
        self.addr = 0x20_0000
        self.stats = {"tests": 0, "tbs": 0, "blocks": 0}

    def test(self, name, tbs, link=100, aw=100, w=100, b_lat=4, err_burst=-1, srst_beats=-1,
             core_lat=0, core_jitter=0, done=100):
        fh = self.fh
        fh.write(f"T {name} {link} {aw} {w} {b_lat} {err_burst} {srst_beats} {core_lat} {core_jitter} {done}\n")
        self.stats["tests"] += 1
        for ti, tb in enumerate(tbs):
            cut = int(srst_beats >= 0 and ti == 0)
            # Output addresses 64-byte aligned, most not on a 1 KB boundary
            self.addr += 0x400 * self.rng.randint(1, 3) + 64 * self.rng.randint(0, 15)
            addr = self.addr
            self.addr += (tb.g + 511) // 512 * 64
            fh.write(f"J {self.tag} {addr:x} {tb.g} {len(tb.e)} {cut}\n")
            data = run_bytes(tb.bits)
            data += bytes(-len(data) % 64)
            for beat in range(0, len(data), 64):
                fh.write("X " + data[beat:beat + 64][::-1].hex() + "\n")
            for r, e_len in enumerate(tb.e):
                fh.write(f"B {tb.bg2} {tb.zc} {tb.kprime} {tb.ncb} {tb.k0} {e_len} {tb.qm} "
                         f"{int(r == len(tb.e) - 1)} {r}\n")
                image = tb.images[r]
                for w in range(WORDS):
                    fh.write("W " + hex_bits_lsb(image[w * SEG:(w + 1) * SEG]) + "\n")
                self.stats["blocks"] += 1
            self.stats["tbs"] += 1
            self.tag += 1
        fh.write("E\n")


def legal_g(rng, c, qm, lo, hi, nl=1, odd=False):
    """G as a multiple of qm nl with at least one unit per block; odd gives G mod 8 != 0 where qm allows."""
    unit = qm * nl
    g = unit * rng.randint(max(c, lo // unit), max(c, hi // unit))
    if odd and qm < 8:
        for _ in range(16):
            if g % 8:
                break
            g += unit
    return g


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=11)
    args = ap.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    rng = random.Random(args.seed)
    path = os.path.join(args.out_dir, "ym_enc_rm_vectors.txt")
    with open(path, "w") as fh:
        wr = Writer(rng, fh)

        # Throughput case: BG1 Zc 384 E 9600 Qm 8 rv0, 8-block transport blocks back to back
        print("gen: throughput case, rate matcher alone")
        tbs = [Tb(rng, 0, 384, 0, 8, 8 * 9600, 8, 0) for _ in range(2)]
        wr.test("throughput", tbs, b_lat=2)
        print("gen: throughput case behind an 85-cycle core")
        tbs = [Tb(rng, 0, 384, 0, 8, 8 * 9600, 8, 0)]
        wr.test("throughput_core85", tbs, b_lat=2, core_lat=85)

        # Every extension row: E = Ncb = 25,344
        print("gen: all-extension case")
        tbs = [Tb(rng, 0, 384, 0, 4, 4 * 25344, 8, 0)]
        wr.test("all_ext", tbs, b_lat=2)
        print("gen: all-extension case behind a 265-cycle core")
        tbs = [Tb(rng, 0, 384, 0, 4, 4 * 25344, 8, 0)]
        wr.test("all_ext_core265", tbs, b_lat=2, core_lat=265)

        # Every Qm, fillers, G not a multiple of 8
        print("gen: every qm")
        tbs = []
        for qm in (1, 2, 4, 6, 8):
            zc = rng.choice((64, 96, 120, 176, 208))
            c = rng.randint(2, 4)
            n = 66 * zc
            tbs.append(Tb(rng, 0, zc, rng.randint(1, zc), c, legal_g(rng, c, qm, c * n // 5, c * n // 2, odd=True),
                          qm, rng.randint(0, 3)))
        wr.test("qm_all", tbs, link=70)

        # Every rv on both graphs, fillers cut the segments, the wrap at Ncb
        print("gen: every rv with fillers and the wrap")
        tbs = []
        for rv in (0, 1, 2, 3):
            for bg2 in (0, 1):
                zc = rng.choice((15, 26, 44, 72, 128, 208))
                n = (50 if bg2 else 66) * zc
                fillers = rng.randint(1, min(3 * zc, (10 if bg2 else 22) * zc - 3 * zc))
                qm = rng.choice((1, 2, 4, 6, 8))
                c = rng.randint(1, 3)
                tbs.append(Tb(rng, bg2, zc, fillers, c, legal_g(rng, c, qm, c * n // 2, c * (n - fillers), odd=True),
                              qm, rv))
        wr.test("rv_fillers", tbs, link=80)

        # Limited-buffer Ncb with rv3 and others, with and without repetition
        print("gen: limited buffer")
        tbs = []
        for rv in (3, 3, 1, 2, 0):
            bg2 = rng.randint(0, 1)
            zc = rng.choice((32, 56, 96, 160, 384))
            k = (10 if bg2 else 22) * zc
            n = (50 if bg2 else 66) * zc
            ncb = rng.randint(k + 2 * zc, n - 1)
            qm = rng.choice((1, 2, 4, 6, 8))
            c = rng.randint(1, 3)
            tbs.append(Tb(rng, bg2, zc, rng.randint(0, zc), c, legal_g(rng, c, qm, c * ncb // 3, c * (ncb + ncb // 2)),
                          qm, rv, ncb=ncb))
        wr.test("lbrm", tbs, link=80)

        # E above Ncb: light repetition, and heavy repetition where E / Qm exceeds the buffer
        print("gen: repetition")
        tbs = [Tb(rng, 1, 2, 3, 1, 1998, 1, 0),
               Tb(rng, 1, 2, 0, 2, 1920, 6, 2),
               Tb(rng, 0, 15, 5, 1, 2984, 8, 1),
               Tb(rng, 0, 36, 20, 2, legal_g(rng, 2, 4, 5200, 10000), 4, 3),
               Tb(rng, 1, 5, 7, 1, 4 * 250 + 2, 2, 1),
               Tb(rng, 0, 208, 100, 2, 2 * 30000 + 4, 4, 2),
               Tb(rng, 1, 2, 1, 3, 3 * 1500, 1, 3, ncb=90)]
        wr.test("repeat", tbs, link=85)

        # Nl above one: E is a multiple of Qm Nl
        print("gen: layers")
        tbs = [Tb(rng, 0, 96, 30, 3, legal_g(rng, 3, 4, 6000, 12000, nl=3), 4, 1, nl=3),
               Tb(rng, 1, 64, 10, 2, legal_g(rng, 2, 6, 3000, 5000, nl=2), 6, 2, nl=2)]
        wr.test("layers", tbs)

        # Backpressure everywhere: core, link between the units, host write channel
        print("gen: backpressure")
        tbs = []
        for _ in range(4):
            qm = rng.choice((2, 4, 6, 8))
            zc = rng.choice((64, 112, 192, 384))
            c = rng.randint(2, 4)
            tbs.append(Tb(rng, 0, zc, rng.randint(0, zc), c, legal_g(rng, c, qm, c * 1500, c * 9000, odd=True),
                          qm, rng.randint(0, 3)))
        wr.test("backpressure", tbs, link=40, aw=30, w=45, b_lat=60, core_lat=20, core_jitter=200, done=40)

        # Many short blocks, most ending in mid-byte and in mid-beat
        print("gen: short blocks")
        tbs = [Tb(rng, 1, 8, 3, 20, legal_g(rng, 20, 1, 20 * 100, 20 * 300, odd=True), 1, 0),
               Tb(rng, 1, 10, 2, 12, legal_g(rng, 12, 2, 12 * 150, 12 * 400, odd=True), 2, 2)]
        wr.test("short_blocks", tbs, link=60, aw=70, w=70, b_lat=20)

        # An error response on one burst
        print("gen: error response")
        tbs = [Tb(rng, 1, 52, 0, 2, legal_g(rng, 2, 2, 1600, 4800), 2, 0) for _ in range(3)]
        wr.test("error", tbs, err_burst=2, aw=70, w=80, b_lat=10)

        # Soft reset in mid-write, then a transport block from the first cycle after it
        print("gen: soft reset")
        tbs = [Tb(rng, 0, 384, 0, 3, 3 * 9600, 8, 0),
               Tb(rng, 1, 40, 11, 2, legal_g(rng, 2, 6, 900, 1800), 6, 1)]
        wr.test("srst", tbs, srst_beats=20, w=60, b_lat=30)

    print(f"gen: {wr.stats['tests']} tests, {wr.stats['tbs']} transport blocks, "
          f"{wr.stats['blocks']} code blocks in {path}")


if __name__ == "__main__":
    main()
