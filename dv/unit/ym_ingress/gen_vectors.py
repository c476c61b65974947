#!/usr/bin/env python3
"""Stimulus and expected drain words for the ym_ingress and ym_rrec unit test.

Rate recovery follows the interface specification (segment order, 8-bit
saturating accumulation) and is checked against py3gpp's _rateRecover wherever
no partial sum saturates, before any vector is written.
"""

import argparse
import math
import os
import random
import sys

import numpy as np
from py3gpp.nrRateRecoverLDPC import _rateRecover

Z_LIST = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a * 2**j <= 384})
RV_N = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def sat(v, m=127):
    return max(-m, min(m, v))


def derive(a, bg2, lbrm_div, c_force=None):
    """Transport-block derivation; returns None when the sizes do not fit."""
    b = a + 24 if a > 3824 else a + 16
    kcb = 3840 if bg2 else 8448
    if b <= kcb:
        c, bp = 1, b
    else:
        c = math.ceil(b / (kcb - 24))
        bp = b + 24 * c
    if bp % c:
        return None
    kp = bp // c
    if bg2:
        kb = 10 if b > 640 else 9 if b > 560 else 8 if b > 192 else 6
    else:
        kb = 22
    zc = next((z for z in Z_LIST if kb * z >= kp), None)
    if zc is None:
        return None
    k = (10 if bg2 else 22) * zc
    n = (50 if bg2 else 66) * zc
    ncb = n
    if lbrm_div:
        ncb = max(kp - 2 * zc + 1 + lbrm_div, min(n, n - lbrm_div * zc))
        ncb = min(ncb, n)
    return dict(a=a, bg2=bg2, c=c, kp=kp, zc=zc, k=k, n=n, ncb=ncb)


def k0_of(p, rv):
    nrv = RV_N[2 if p['bg2'] else 1][rv]
    return (nrv * p['ncb'] // p['n']) * p['zc']


def scale_llr(x, s):
    return sat((x * s + 16) >> 5)


def recover(p, k0, e, qm, y):
    """Soft buffer of one block in segment order, with its received map."""
    zc, kp, ncb = p['zc'], p['kp'], p['ncb']
    fs, fe = kp - 2 * zc, p['k'] - 2 * zc
    seq = [q for q in list(range(k0, ncb)) + list(range(0, k0)) if not fs <= q < fe]
    soft = [0] * ncb
    raw = [0] * ncb
    peak = [0] * ncb
    eq = e // qm
    for s in range(0, eq, 64):
        for j in range(qm):
            for i in range(s, min(s + 64, eq)):
                pos = seq[(j * eq + i) % len(seq)]
                v = y[i * qm + j]
                soft[pos] = sat(soft[pos] + v)
                raw[pos] += v
                peak[pos] = max(peak[pos], abs(raw[pos]))
    written = {seq[idx % len(seq)] for idx in range(min(e, len(seq)))} if e else set()
    # Cross-check against py3gpp where nothing saturated
    if e:
        info = dict(K=p['k'], Zc=zc, F=p['k'] - kp, N=p['n'])
        ref = _rateRecover(np.array(y, dtype=float), info, k0, ncb, qm)
        for q in range(ncb):
            if fs <= q < fe or peak[q] > 127:
                continue
            if ref[q] != soft[q]:
                sys.exit(f"model differs from py3gpp at position {q}: {soft[q]} vs {ref[q]}")
    return soft, written, len(seq)


def words_of(p, soft, written):
    zc, ncb = p['zc'], p['ncb']
    ncols = 48 if p['bg2'] else 64
    ncols += 2
    kernel = 12 if p['bg2'] else 24
    rx = 0
    for q in written:
        rx |= 1 << (q // zc)
    cols = [c for c in range(ncols) if c < kernel or (rx >> c) & 1]
    nw = (zc + 63) // 64
    out = []
    for ci, c in enumerate(cols):
        for w in range(nw):
            lanes = []
            for l in range(64):
                off = 64 * w + l
                q = c * zc + off
                lanes.append(soft[q] if off < zc and q < ncb else 0)
            out.append((c, w, int(w == nw - 1), int(w == nw - 1 and ci == len(cols) - 1), lanes))
    return rx, out


def hexword(lanes):
    v = 0
    for l, x in enumerate(lanes):
        v |= (x & 0xFF) << (8 * l)
    return f"{v:0128x}"


class Writer:
    def __init__(self, rng, fh):
        self.rng = rng
        self.fh = fh
        self.tb = 0
        self.tag_drops = 0
        self.beats = 0
        self.pkt_start = 0
        self.pkt_beats = 0

    def packet(self, tag, llrs, extra_beats=0, cut_beats=None):
        beats = [llrs[i:i + 64] for i in range(0, len(llrs), 64)]
        if beats and len(beats[-1]) < 64:
            beats[-1] = beats[-1] + [self.rng.randint(-128, 127) for _ in range(64 - len(beats[-1]))]
        beats += [[self.rng.randint(-128, 127) for _ in range(64)] for _ in range(extra_beats)]
        if cut_beats is not None:
            beats = beats[:cut_beats]
        self.pkt_start = self.beats
        self.pkt_beats = len(beats)
        self.beats += len(beats)
        self.fh.write(f"P {tag} {len(beats)}\n")
        for i, bt in enumerate(beats):
            self.fh.write(f"D {int(i == len(beats) - 1)} {hexword(bt)}\n")

    def junk_packet(self, tag, nbeats):
        self.packet(tag, [self.rng.randint(-128, 127) for _ in range(64 * nbeats)])

    def soft_reset(self, beat, hold_records):
        """Soft reset right after beat `beat` (1-based) of the last packet written."""
        assert 1 <= beat <= self.pkt_beats
        self.fh.write(f"R {self.pkt_start + beat} {self.pkt_start + self.pkt_beats} {int(hold_records)}\n")

    def job(self, p, qm, nl, gp, rv, scale, mag, mode='exact', wrong_tag=False, extra=None):
        rng = self.rng
        tag = rng.randint(0, 0xFFFF)
        c = p['c']
        g = nl * qm * gp
        num_lo = c - (gp % c)
        e_lo = nl * qm * (gp // c)
        e_hi = nl * qm * (-(-gp // c))
        k0 = k0_of(p, rv)
        self.fh.write(f"T {tag} 0 {g} {qm} {c} {num_lo} {e_lo} {e_hi} {scale}\n")
        if wrong_tag:
            self.junk_packet(tag ^ 0x5A5A, rng.randint(1, 3))
            self.tag_drops += 1
        x = [rng.randint(-mag, mag) for _ in range(g)]
        nbeats = -(-g // 64)
        err = 0
        if mode == 'short':
            cut = rng.randint(1, max(1, nbeats - 1))
            self.packet(tag, x, cut_beats=cut)
            x = x[:64 * cut] + [0] * max(0, g - 64 * cut)
            x = x[:g]
            err = int(cut < nbeats)
        elif mode == 'long':
            self.packet(tag, x, extra_beats=extra or rng.randint(1, 3))
            err = 1
        else:
            self.packet(tag, x)
        y = [scale_llr(v, scale) for v in x]
        start = 0
        for r in range(c):
            e = e_lo if r < num_lo else e_hi
            self.fh.write(f"C {r} {c} {int(r == c - 1)} {p['bg2']} {p['zc']} {p['kp']} "
                          f"{p['ncb']} {k0} {e}\n")
        for r in range(c):
            e = e_lo if r < num_lo else e_hi
            soft, written, length = recover(p, k0, e, qm, y[start:start + e])
            start += e
            rx, words = words_of(p, soft, written)
            kfinal = int(k0 == 0 and e <= length)
            self.fh.write(f"X {r} {rx:017x} {kfinal} {len(words)}\n")
            for col, w, cl, bl, lanes in words:
                self.fh.write(f"W {col} {w} {cl} {bl} {hexword(lanes)}\n")
        self.fh.write(f"E {tag} {err}\n")
        self.tb += 1

    def fence(self):
        """Hold later packets until every block written so far has drained."""
        self.fh.write("Q\n")

    def desc_err(self):
        tag = self.rng.randint(0, 0xFFFF)
        self.fh.write(f"T {tag} 1 0 0 0 0 0 0 32\n")
        self.junk_packet(tag, self.rng.randint(1, 4))
        self.fh.write(f"E {tag} 0\n")
        self.tb += 1


def tail_in_last_beat(g, e_last):
    """The last block's final partial chunk lies inside the packet's last beat,
    behind the end of the chunk before it."""
    last_beat = g - 64 * ((g - 1) // 64)
    return 0 < e_last % 64 < last_beat


def pick(rng, bg2, a_lo, a_hi, lbrm):
    while True:
        a = rng.randint(a_lo, a_hi) // 8 * 8
        if a == 0:
            continue
        p = derive(a, bg2, rng.choice([1, 2, 5, 9]) if lbrm else 0)
        if p is not None and p['zc'] <= 384 and (not bg2 or p['kp'] <= 3840):
            return p


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "vectors.txt"), "w") as fh:
        wr = Writer(rng, fh)

        # Throughput case: BG1, Zc 384, E 9600, Qm 8, eight blocks
        p = derive(63000, 0, 0)
        assert p['zc'] == 384 and p['c'] == 8
        wr.job(p, 8, 1, 9600, 0, 32, 127)
        print("throughput job written", flush=True)

        # Every Qm, both graphs, every rv, with and without limited buffer
        for qm in (1, 2, 4, 6, 8):
            for bg2 in (0, 1):
                for rv in range(4):
                    lbrm = rng.random() < 0.4
                    p = pick(rng, bg2, 24, 9000 if not bg2 else 3700, lbrm)
                    nl = rng.randint(1, 4)
                    rate_g = int(p['c'] * (p['kp'] + rng.randint(0, 2 * p['kp'])) / (nl * qm))
                    gp = max(1, min(rate_g, 3000 // qm))
                    scale = rng.choice([32, 16, 48, 200, 7])
                    mode = rng.choice(['exact'] * 6 + ['short', 'long'])
                    wr.job(p, qm, nl, gp, rv, scale, 127, mode, wrong_tag=rng.random() < 0.2)
            print(f"qm {qm} jobs written", flush=True)

        # Repetition beyond the non-filler length, small magnitudes and saturating ones
        for qm, mag in ((2, 3), (6, 127), (1, 2), (8, 127), (4, 5)):
            p = pick(rng, 1, 24, 300, False)
            gp = (3 * p['ncb'] + rng.randint(0, 500)) // qm
            wr.job(p, qm, 1, gp, rng.randint(0, 3), 32, mag)
        print("repetition jobs written", flush=True)

        # Segments that end exactly at the filler start, and fillers that reach Ncb
        for ncb, qm, gp in ((4224, 1, 2000), (4224, 2, 1400), (1024, 1, 1500), (1024, 2, 900)):
            p = dict(bg2=0, c=1, kp=768, zc=64, k=22 * 64, n=66 * 64, ncb=ncb)
            wr.job(p, qm, 1, gp, 0, 32, 127)
        print("filler-edge jobs written", flush=True)

        # Small blocks: several per beat and blocks without LLRs
        for _ in range(3):
            p = pick(rng, 1, 24, 200, False)
            wr.job(p, 2, 1, rng.randint(1, 40), rng.randint(0, 3), 32, 127)
        p = pick(rng, 0, 40000, 60000, False)
        wr.job(p, 1, 1, p['c'] - 2, 0, 32, 127)

        # Descriptor errors between good jobs
        wr.desc_err()
        p = pick(rng, 0, 500, 2000, True)
        wr.job(p, 4, 2, 400, 3, 32, 127, 'exact', wrong_tag=True)
        wr.desc_err()
        print("descriptor-error jobs written", flush=True)

        # Soft reset at beat 100 of a 300-beat packet; the next records wait until
        # the rest of the cut packet has been dropped
        p = derive(8000, 0, 0)
        wr.job(pick(rng, 1, 200, 2000, False), 4, 1, 300, 0, 32, 127)
        wr.job(p, 2, 1, 9600, 0, 32, 127)
        assert wr.pkt_beats == 300
        wr.soft_reset(100, True)
        wr.job(pick(rng, 0, 2000, 8000, False), 6, 1, 1200, 0, 32, 127)
        wr.job(pick(rng, 1, 200, 3000, True), 2, 1, 700, 2, 32, 127, wrong_tag=True)
        wr.job(pick(rng, 0, 9000, 30000, False), 8, 1, 2000, 1, 32, 127)

        # Soft reset at a random beat, records offered in the first cycle after it
        for _ in range(3):
            p = pick(rng, rng.randint(0, 1), 500, 3500, False)
            wr.job(p, 4, 1, 1500, rng.randint(0, 3), 32, 127)
            wr.soft_reset(rng.randint(1, wr.pkt_beats - 1), False)
            wr.job(pick(rng, 0, 24, 3000, False), 2, 1, rng.randint(50, 900), 0, 32, 127)

        # Soft reset on the last beat of a packet, so nothing is left to drop
        wr.job(pick(rng, 1, 24, 2000, False), 2, 1, 500, 0, 32, 127)
        fh.write(f"T {rng.randint(0, 0xFFFF)} 0 64 1 1 1 64 64 32\n")
        wr.soft_reset(wr.pkt_beats, False)
        wr.job(pick(rng, 1, 24, 2000, False), 1, 1, 400, 0, 32, 127, wrong_tag=True)

        # Soft reset inside a wrong-tag packet and inside the dropped tail of a long one
        wr.job(pick(rng, 0, 24, 2000, False), 2, 1, 300, 0, 32, 127)
        tag = rng.randint(0, 0xFFFF)
        fh.write(f"T {tag} 0 64 1 1 1 64 64 32\n")
        wr.junk_packet(tag ^ 0x00FF, 6)
        wr.tag_drops += 1
        wr.soft_reset(3, rng.random() < 0.5)
        wr.job(pick(rng, 0, 24, 2000, False), 2, 1, 300, 0, 32, 127, mode='long', extra=5)
        wr.soft_reset(wr.pkt_beats - 2, False)
        wr.job(pick(rng, 1, 24, 2000, False), 8, 1, 250, 3, 32, 127)
        wr.job(pick(rng, 0, 24, 2000, False), 2, 1, 300, 0, 32, 127, wrong_tag=True)
        print("soft-reset jobs written", flush=True)

        # Last blocks that end inside the packet's last beat, with nothing sent
        # after them until they have drained; graphs and lifting sizes change
        # between consecutive transport blocks
        for a, bg2, qm, gp, prev in ((17016, 0, 6, 3300, (7992, 1, 4, 2700)),
                                     (8456, 0, 2, 5001, None),
                                     (4000, 1, 4, 1200, (26976, 1, 2, 8000))):
            if prev is not None:
                wr.job(derive(prev[0], prev[1], 0), prev[2], 1, prev[3], 0, 32, 127)
            p = derive(a, bg2, 0)
            e_last = qm * -(-gp // p['c'])
            assert tail_in_last_beat(qm * gp, e_last)
            wr.job(p, qm, 1, gp, 0, 32, 127)
            wr.fence()
        for i in range(6):
            while True:
                bg2 = rng.randint(0, 1)
                p = pick(rng, bg2, 24, 20000 if not bg2 else 3700, rng.random() < 0.3)
                qm = rng.choice((1, 2, 4, 6, 8))
                nl = rng.randint(1, 2)
                gp = rng.randint(p['c'], max(p['c'], 4000 // qm))
                e_last = nl * qm * -(-gp // p['c'])
                if tail_in_last_beat(nl * qm * gp, e_last):
                    break
            wr.job(p, qm, nl, gp, rng.randint(0, 3), 32, 127, 'short' if i == 5 else 'exact')
            wr.fence()
        print("last-beat tail jobs written", flush=True)
        fh.write(f"Z {wr.tag_drops}\n")
    print(f"{wr.tb} transport blocks, {wr.tag_drops} wrong-tag packets", flush=True)


if __name__ == "__main__":
    main()
