#!/usr/bin/env python3
"""Payloads and expected information columns of the ym_enc_in unit test."""

import argparse
import copy
import os
import random

import numpy as np
from py3gpp import nrCRCEncode, nrCodeBlockSegmentLDPC
from py3gpp.nrDLSCHInfo import getCBSInfo

Z_MAX = 384
MAX_CB = 152
BURST = 16


def bursts(addr, beats):
    """Bursts of a run by the bus rule: cut at 1 KB boundaries and at the run end."""
    out = []
    while beats:
        n = min(BURST - ((addr >> 6) & 15), beats)
        out.append(n)
        addr += 64 * n
        beats -= n
    return out


def derive(a, bg2):
    """C, K', Zc and the CRC of a transport block, or None when the encode job is illegal."""
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    info = getCBSInfo(b, 2 if bg2 else 1)
    c, zc = int(info["C"]), int(info["Zc"])
    kprime = int(info["K"]) - int(info["F"])
    if zc > Z_MAX or c > MAX_CB or b % (8 * c) != 0:
        return None
    if bg2 and kprime > 3840:
        return None
    return c, kprime, zc, crc_len


class Job:
    def __init__(self, rng, tag, addr, a, bg2, err_bursts=0, err_last=False):
        d = derive(a, bg2)
        assert d is not None, f"illegal job A={a} bg2={bg2}"
        self.c, self.kprime, self.zc, crc_len = d
        self.tag = tag
        self.addr = addr
        self.a = a
        self.bg2 = bg2
        self.crc24 = int(crc_len == 24)
        self.beats = (a + 511) // 512
        self.cols = 10 if bg2 else 22

        # Memory: the payload bytes, then stray bytes up to the end of the last beat
        nbytes = a // 8
        mem = bytearray(rng.getrandbits(8) for _ in range(64 * self.beats))
        payload = bytearray(mem[:nbytes])

        # Bursts with an error response read as zero, whatever beat carries the error
        split = bursts(addr, self.beats)
        self.errors = []
        picks = rng.sample(range(len(split)), min(err_bursts, len(split)))
        if err_last:
            picks = [len(split) - 1]
        for k in picks:
            self.errors.append((k, rng.randrange(split[k])))
        first = 0
        for k, n in enumerate(split):
            if any(e[0] == k for e in self.errors):
                lo, hi = 64 * first, min(64 * (first + n), nbytes)
                payload[lo:hi] = bytes(max(0, hi - lo))
            first += n
        self.mem = mem

        # Expected code blocks from py3gpp: TB CRC, segmentation, CRC24B, fillers as 0
        bits = np.unpackbits(np.frombuffer(bytes(payload), dtype=np.uint8)).astype(int)
        with_crc = nrCRCEncode(bits, "24A" if self.crc24 else "16")[:, 0]
        cbs = nrCodeBlockSegmentLDPC(with_crc, 2 if bg2 else 1)
        k = self.cols * self.zc
        assert cbs.shape == (k, self.c), (cbs.shape, k, self.c)
        self.blocks = []
        for r in range(self.c):
            blk = np.where(cbs[:, r] < 0, 0, cbs[:, r])
            assert np.all(cbs[self.kprime:, r] == -1) and np.all(cbs[:self.kprime, r] >= 0)
            cols = []
            for j in range(self.cols):
                v = 0
                for lane, bit in enumerate(blk[j * self.zc:(j + 1) * self.zc]):
                    v |= int(bit) << lane
                cols.append(v)
            self.blocks.append(cols)

    def write(self, fh):
        fh.write(f"J {self.tag} {self.addr:x} {self.a} {self.c} {self.kprime} {self.zc} {self.bg2} "
                 f"{self.crc24} {self.beats} {int(bool(self.errors))} {len(self.errors)}\n")
        for k, beat in self.errors:
            fh.write(f"X {k} {beat}\n")
        for n in range(self.beats):
            fh.write("M " + int.from_bytes(self.mem[64 * n:64 * (n + 1)], "little").to_bytes(64, "big").hex()
                     + "\n")
        for cols in self.blocks:
            for v in cols:
                fh.write(f"K {v:096x}\n")


def legal_a(rng, bg2, lo, hi, want_c=None):
    """A random legal payload size in [lo, hi] bits, with C = want_c when given."""
    for _ in range(20000):
        a = 8 * rng.randint(max(1, lo // 8), hi // 8)
        d = derive(a, bg2)
        if d is not None and (want_c is None or d[0] == want_c):
            return a
    raise RuntimeError(f"no legal size in [{lo}, {hi}] for bg2={bg2} C={want_c}")


class Writer:
    def __init__(self, rng, fh):
        self.rng = rng
        self.fh = fh
        self.tag = 1
        self.addr = 0x20_0000
        self.stats = {"tests": 0, "jobs": 0, "blocks": 0}

    def job(self, a, bg2, err_bursts=0, align=None, err_last=False):
        # Payload runs at scattered 64-byte offsets, often a few beats short of a 1 KB boundary
        self.addr += 0x400 * self.rng.randint(1, 4)
        off = align if align is not None else self.rng.choice([0, 64 * self.rng.randint(1, 15), 0x3C0])
        addr = (self.addr & ~0x3FF) + off
        j = Job(self.rng, self.tag, addr, a, bg2, err_bursts, err_last)
        self.addr = addr + 64 * j.beats
        self.tag += 1
        return j

    def again(self, job):
        """The same payload under a new tag at the next free 1 KB boundary."""
        j = copy.copy(job)
        self.addr = (self.addr + 0x7FF) & ~0x3FF
        j.addr = self.addr
        j.tag = self.tag
        self.addr += 64 * j.beats
        self.tag += 1
        return j

    def test(self, name, jobs, ar=100, r=100, lat=(2, 30), cb=100, blk=100, hold=(0, 20),
             srst_beats=-1, rst_beats=-1):
        self.fh.write(f"T {name} {ar} {r} {lat[0]} {lat[1]} {cb} {blk} {hold[0]} {hold[1]} "
                      f"{srst_beats} {rst_beats}\n")
        for j in jobs:
            j.write(self.fh)
            self.stats["jobs"] += 1
            self.stats["blocks"] += j.c
        self.fh.write("E\n")
        self.stats["tests"] += 1
        print(f"gen: {name}: {len(jobs)} transport blocks, {sum(j.c for j in jobs)} code blocks, "
              f"C {sorted({j.c for j in jobs})}, Zc {sorted({j.zc for j in jobs})}")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=11)
    args = ap.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    rng = random.Random(args.seed)
    path = os.path.join(args.out_dir, "ym_enc_in_vectors.txt")
    with open(path, "w") as fh:
        wr = Writer(rng, fh)

        # One block: CRC16 at the smallest sizes (Zc 2 with a tail across many columns), CRC24A
        jobs = [wr.job(8, 0), wr.job(16, 1), wr.job(legal_a(rng, 1, 300, 3824), 1),
                wr.job(3824, 0), wr.job(3832, 0), wr.job(legal_a(rng, 0, 3840, 8424), 0),
                wr.job(8424, 0), wr.job(legal_a(rng, 1, 24, 280), 1), wr.job(504, 0), wr.job(488, 1)]
        wr.test("single_block", jobs, lat=(1, 40), ar=70, r=80, cb=60, blk=70)

        # Two and more blocks of both graphs; a block edge on a beat edge (A 9192)
        jobs = [wr.job(9192, 0), wr.job(legal_a(rng, 0, 8500, 16800, 2), 0),
                wr.job(legal_a(rng, 1, 3900, 7600, 2), 1), wr.job(legal_a(rng, 1, 7700, 15000), 1),
                wr.job(legal_a(rng, 0, 17000, 60000), 0), wr.job(legal_a(rng, 1, 20000, 60000), 1)]
        wr.test("multi_block", jobs, lat=(2, 60), ar=80, r=75, cb=80, blk=60)

        # Many blocks with fillers in every block
        jobs = [wr.job(legal_a(rng, 1, 70000, 90000), 1), wr.job(legal_a(rng, 0, 90000, 110000), 0)]
        wr.test("many_blocks", jobs, lat=(2, 20), hold=(0, 10))

        # Odd lifting sizes: Zc 15 and 208, and small sizes that end mid-beat
        picks = []
        for zc, bg2 in ((15, 0), (15, 1), (208, 0), (208, 1), (7, 0), (36, 1), (352, 0)):
            for _ in range(4000):
                a = legal_a(rng, bg2, 8, 30000)
                if derive(a, bg2)[2] == zc:
                    picks.append((a, bg2))
                    break
            else:
                raise RuntimeError(f"no size with Zc {zc}")
        wr.test("odd_zc", [wr.job(a, bg2) for a, bg2 in picks], lat=(1, 25), ar=90, r=90)

        # Error responses on some bursts, interleaved with clean transport blocks
        jobs = [wr.job(legal_a(rng, 0, 20000, 40000), 0, err_bursts=1),
                wr.job(legal_a(rng, 1, 500, 3000), 1),
                wr.job(legal_a(rng, 1, 8000, 20000), 1, err_bursts=2),
                wr.job(legal_a(rng, 0, 4000, 8000), 0, err_bursts=1),
                wr.job(legal_a(rng, 0, 9000, 30000), 0),
                wr.job(legal_a(rng, 1, 8, 512), 1, err_last=True),
                wr.job(legal_a(rng, 0, 8200, 8700), 0, align=0, err_last=True)]
        assert [len(bursts(j.addr, j.beats)) for j in jobs[-2:]] == [1, 2] and jobs[-1].beats == 17
        wr.test("read_errors", jobs, lat=(2, 50), ar=60, r=70)

        # Random legal sizes of both graphs, some with an error response
        jobs = []
        for _ in range(12):
            bg2 = rng.randint(0, 1)
            jobs.append(wr.job(legal_a(rng, bg2, 8, 20000), bg2, err_bursts=int(rng.random() < 0.3)))
        wr.test("random_mix", jobs, lat=(1, 80), ar=75, r=65, cb=70, blk=50, hold=(0, 40))

        # Throughput case: BG1, Zc 384, 8 blocks per transport block, 120-cycle latency
        a8 = 8 * 8424 - 24
        assert derive(a8, 0) == (8, 8448, 384, 24)
        first = wr.job(a8, 0, align=0)
        jobs = [first] + [wr.again(first) for _ in range(3)]
        wr.test("throughput", jobs, lat=(120, 120), hold=(0, 0))
        wr.test("throughput_core", [wr.again(first) for _ in range(4)], lat=(120, 120), hold=(85, 85))
        wr.test("throughput_near", [wr.again(first) for _ in range(2)], lat=(4, 4), hold=(0, 0))

        # Soft reset in mid-read, and a hard reset in mid-traffic
        jobs = [wr.job(legal_a(rng, 0, 30000, 60000), 0), wr.job(legal_a(rng, 1, 4000, 9000), 1),
                wr.job(legal_a(rng, 0, 9000, 20000), 0), wr.job(legal_a(rng, 1, 300, 2000), 1)]
        wr.test("soft_reset", jobs, lat=(10, 60), srst_beats=40)
        jobs = [wr.job(legal_a(rng, 1, 30000, 50000), 1), wr.job(legal_a(rng, 0, 9000, 20000), 0),
                wr.job(legal_a(rng, 0, 4000, 9000), 0)]
        wr.test("hard_reset", jobs, lat=(10, 60), rst_beats=50)

    print(f"gen: {wr.stats['tests']} tests, {wr.stats['jobs']} transport blocks, "
          f"{wr.stats['blocks']} code blocks in {path}")


if __name__ == "__main__":
    main()
