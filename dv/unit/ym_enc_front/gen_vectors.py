#!/usr/bin/env python3
"""Encode descriptors and expected derivations of the ym_enc_front unit test.

The derivation and the legality checks come from the encoder of the
reference model. C, K' and Zc of every legal descriptor are checked against
py3gpp's segmentation before any vector is written. The reserved bits of
most descriptors are filled with random values, among them the decode-only
fields in values that a decode descriptor may not hold.
"""

import argparse
import os
import random
import sys

from py3gpp.nrDLSCHInfo import getCBSInfo

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
from ym_model.encoder import EncDescriptor, derive_encode  # noqa: E402  derivation of the reference model

Z_MAX = 384
E_LIMIT = (1 << 24) - 1

# Bits that the encode descriptor uses, per byte
USED = {0: 0xFF, 1: 0xFF, 2: 0x81, 3: 0x7F, 4: 0x03, 8: 0xFF, 9: 0xFF, 10: 0xFF}
USED.update({b: 0xFF for b in range(12, 20)})
USED.update({b: 0xFF for b in range(24, 48)})

# Decode-only fields that would make a decode descriptor illegal: harq_en with an odd harq_addr
# is not reachable here, because tb_addr takes its place and must be aligned.
DECODE_TRAPS = (
    {2: 0x10},             # compand in a build without companding
    {4: 0x30},             # pre_iter 3
    {5: 0x00},             # max_iter 0
    {48: 0x01, 49: 0x00},  # budget_en with min_iter 0
    {52: 0x01, 56: 0x04},  # soft_en with an odd soft_addr
    {2: 0x08},             # harq_en
)


def pack(desc, rng, reserved):
    """The 64 bytes of a descriptor, with random reserved bits when asked."""
    raw = bytearray(desc.pack())
    if reserved:
        for b in range(64):
            raw[b] |= rng.getrandbits(8) & ~USED.get(b, 0) & 0xFF
        for trap in rng.sample(DECODE_TRAPS, rng.randint(1, 3)):
            for b, value in trap.items():
                raw[b] = (raw[b] & USED.get(b, 0)) | (value & ~USED.get(b, 0) & 0xFF)
    assert EncDescriptor.unpack(bytes(raw)) == desc, "reserved bits leak into a field"
    return bytes(raw)


class Job:
    def __init__(self, rng, desc, reserved=True, read_err=0, out_err=0, bresp_err=0, rresp_err=0,
                 want=None):
        self.desc = desc
        self.raw = pack(desc, rng, reserved)
        self.p = derive_encode(desc, Z_MAX)
        if want is not None:
            assert self.p.errors == [want], (want, self.p.errors, desc)
        self.legal = self.p.legal
        self.read_err = read_err if self.legal else 0
        self.out_err = out_err if self.legal else 0
        self.bresp_err = bresp_err
        self.rresp_err = rresp_err
        if self.legal:
            self.cross_check()

    def cross_check(self):
        """C, K' and Zc against py3gpp's segmentation."""
        p = self.p
        info = getCBSInfo(p.B, 2 if self.desc.bg2 else 1)
        kprime = int(info["K"]) - int(info["F"])
        assert (int(info["C"]), kprime, int(info["Zc"])) == (p.C, p.Kp, p.zc), (info, p)
        assert p.e_hi <= E_LIMIT and p.zc <= Z_MAX

    def line(self):
        p = self.p
        value = int.from_bytes(self.raw, "little")
        fields = (p.C, p.Kp, p.zc, p.ils, p.Ncb, p.k0, p.e_lo, p.e_hi, p.num_lo, p.tb_crc24) \
            if self.legal else (0,) * 10
        return (f"D {value:0128x} {int(self.legal)} " + " ".join(str(v) for v in fields)
                + f" {self.read_err} {self.out_err} {self.bresp_err} {self.rresp_err}\n")


def aligned(rng):
    return rng.getrandbits(58) << 6


def legal_desc(rng, big=False, bg2=None, c_max=None):
    """A random legal descriptor."""
    for _ in range(10000):
        d = EncDescriptor(tag=rng.getrandbits(16), bg2=rng.randint(0, 1) if bg2 is None else bg2,
                          qm=rng.choice((1, 2, 4, 6, 8)), nl=rng.randint(1, 4), rv=rng.randint(0, 3),
                          out_addr=aligned(rng), tb_addr=aligned(rng), cookie=rng.getrandbits(64))
        hi = 1_200_000 if big else rng.choice((3824, 8424, 40000, 120000))
        d.tbs = 8 * rng.randint(1, hi // 8)
        if rng.random() < 0.3:
            d.lbrm = 1
            d.tbs_lbrm = rng.randint(1, 1 << rng.randint(4, 24))
        p = derive_encode(d, Z_MAX)
        if "tbs" in p.errors or p.C == 0 or "kprime_byte" in p.errors or "bprime" in p.errors \
                or "num_cb" in p.errors or "zc" in p.errors:
            continue
        if c_max is not None and p.C > c_max:
            continue
        step = d.qm * d.nl
        gp = p.C * rng.randint(1, min(3000, E_LIMIT // (step * 2))) + rng.randint(0, p.C - 1)
        d.g = step * gp
        if derive_encode(d, Z_MAX).legal:
            return d
    raise RuntimeError("no legal descriptor found")


def find_tbs(rng, bg2, error, lo=3840, hi=320_000):
    """A payload size whose only fault is the given segmentation error."""
    for _ in range(200000):
        a = 8 * rng.randint(lo // 8, hi // 8)
        d = EncDescriptor(tbs=a, bg2=bg2, qm=2, g=2 * 100000)
        p = derive_encode(d, Z_MAX)
        if p.errors == [error]:
            return a
    raise RuntimeError(f"no size with {error}")


def illegal_jobs(rng):
    """One descriptor per legality check, each with that single fault."""
    base = legal_desc(rng, c_max=4)
    cases = [
        ({"qm": 3}, "qm"), ({"qm": 0}, "qm"), ({"qm": 12}, "qm"),
        ({"nl": 0}, "nl"), ({"nl": 5}, "nl"), ({"nl": 7}, "nl"),
        ({"out_addr": base.out_addr | 0x1}, "out_addr"), ({"out_addr": base.out_addr | 0x20}, "out_addr"),
        ({"tb_addr": base.tb_addr | 0x8}, "tb_addr"), ({"tb_addr": base.tb_addr | 0x3F}, "tb_addr"),
        ({"lbrm": 1, "tbs_lbrm": 0}, "tbs_lbrm"),
    ]
    jobs = []
    for change, want in cases:
        jobs.append(Job(rng, base.copy(tag=rng.getrandbits(16), cookie=rng.getrandbits(64), **change),
                        want=want))

    # Sizes: zero, not a byte multiple, too many blocks for either graph
    big = (find_tbs(rng, 0, "num_cb", 1_282_000, 1_400_000), find_tbs(rng, 1, "num_cb", 578_000, 700_000))
    for tbs, bg2, want in ((0, 0, None), (12, 0, "tbs"), (1604, 1, "tbs"), (big[0], 0, "num_cb"),
                           (big[1], 1, "num_cb")):
        d = EncDescriptor(tag=rng.getrandbits(16), bg2=bg2, qm=2, nl=1, tbs=tbs, g=2 * 400_000,
                          out_addr=aligned(rng), tb_addr=aligned(rng), cookie=rng.getrandbits(64))
        jobs.append(Job(rng, d, want=want))
    assert "tbs" in jobs[-5].p.errors

    # B' not a multiple of C, and K' not a byte multiple with C above 1
    for bg2 in (0, 1):
        for want in ("bprime", "kprime_byte"):
            d = EncDescriptor(tag=rng.getrandbits(16), bg2=bg2, qm=2, nl=1, tbs=find_tbs(rng, bg2, want),
                              g=2 * 100000, out_addr=aligned(rng), tb_addr=aligned(rng),
                              cookie=rng.getrandbits(64))
            jobs.append(Job(rng, d, want=want))

    # G: zero, not a multiple of Qm Nl, G' below C, E above 2^24 - 1
    d = legal_desc(rng, bg2=0, c_max=8)
    p = derive_encode(d, Z_MAX)
    while p.C < 3:
        d = legal_desc(rng, bg2=0)
        p = derive_encode(d, Z_MAX)
    step = d.qm * d.nl
    for g, want in ((0, "g"), (d.g + 1 if step > 1 else None, "g"), (step * (p.C - 1), "g_below_c"),
                    (step * p.C * ((E_LIMIT // step) + 1), "e")):
        if g is None or g >= 1 << 32:
            continue
        jobs.append(Job(rng, d.copy(g=g, tag=rng.getrandbits(16)), want=want))
    d = EncDescriptor(tag=rng.getrandbits(16), qm=1, nl=1, tbs=800, g=E_LIMIT + 1, out_addr=aligned(rng),
                      tb_addr=aligned(rng), cookie=rng.getrandbits(64))
    jobs.append(Job(rng, d, want="e"))

    # The largest legal E, and G' equal to C, at the edge of the last two checks
    jobs.append(Job(rng, d.copy(g=E_LIMIT, tag=rng.getrandbits(16))))
    jobs.append(Job(rng, d.copy(qm=8, nl=4, g=32 * p.C, tbs=p.A, bg2=0, tag=rng.getrandbits(16))))
    assert jobs[-2].legal and jobs[-1].legal
    return jobs


class Writer:
    def __init__(self, fh):
        self.fh = fh
        self.stats = {"tests": 0, "jobs": 0, "illegal": 0, "blocks": 0}

    def test(self, name, jobs, desc_size, cmpl_size, desc_base, cmpl_base, enable_delay=0, ar_pct=80,
             r_lat=(2, 20), ds_pct=70, done_lat=30, b_lat=(2, 20), cons_lag=(0, 10), free_order=0,
             reset_kind=0, reset_at=0):
        self.fh.write(f"T {name} {desc_size} {cmpl_size} {desc_base:x} {cmpl_base:x} {enable_delay} {ar_pct} "
                      f"{r_lat[0]} {r_lat[1]} {ds_pct} {done_lat} {b_lat[0]} {b_lat[1]} {cons_lag[0]} "
                      f"{cons_lag[1]} {free_order} {reset_kind} {reset_at}\n")
        for j in jobs:
            self.fh.write(j.line())
        self.fh.write("E\n")
        illegal = sum(not j.legal for j in jobs)
        blocks = sum(j.p.C for j in jobs if j.legal)
        self.stats["tests"] += 1
        self.stats["jobs"] += len(jobs)
        self.stats["illegal"] += illegal
        self.stats["blocks"] += blocks
        print(f"gen: {name}: {len(jobs)} descriptors, {illegal} illegal, {blocks} code blocks")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--seed", type=int, default=23)
    args = ap.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    rng = random.Random(args.seed)
    path = os.path.join(args.out_dir, "ym_enc_front_vectors.txt")

    def flags(p_read=0.0, p_out=0.0, p_b=0.0):
        return dict(read_err=int(rng.random() < p_read), out_err=int(rng.random() < p_out),
                    bresp_err=int(rng.random() < p_b))

    with open(path, "w") as fh:
        wr = Writer(fh)

        # Legal jobs through wrapping rings, fetch held off by the enable at first
        jobs = [Job(rng, legal_desc(rng), reserved=(k % 3 != 0)) for k in range(24)]
        wr.test("fetch_wrap", jobs, 5, 6, 0x1234_5678_9ABC_0000, 0xFEDC_BA98_0000_1000, enable_delay=200)

        # Every legality check, each next to legal jobs
        bad = illegal_jobs(rng)
        jobs = []
        for j in bad:
            jobs.append(j)
            if rng.random() < 0.5:
                jobs.append(Job(rng, legal_desc(rng, c_max=3)))
        wr.test("illegal_fields", jobs, 8, 16, 0x40, 0x8000_0000_0000_0040, r_lat=(1, 8), ds_pct=60)

        # Large transport blocks, lifting sizes and block counts of both graphs
        jobs = [Job(rng, legal_desc(rng, big=True), **flags(0.2, 0.2)) for _ in range(10)]
        jobs += [Job(rng, legal_desc(rng, bg2=k % 2), **flags(0.2, 0.2)) for k in range(10)]
        wr.test("sizes", jobs, 32, 32, 0x10_0000, 0x20_0000, ds_pct=50, done_lat=60)

        # Random mix with payload and output errors, completion write errors and reports in any order
        jobs = []
        for _ in range(60):
            if rng.random() < 0.15:
                jobs.append(Job(rng, rng.choice(bad).desc.copy(tag=rng.getrandbits(16)), bresp_err=int(
                    rng.random() < 0.1)))
            else:
                jobs.append(Job(rng, legal_desc(rng, c_max=12), **flags(0.2, 0.2, 0.1)))
        wr.test("random_mix", jobs, 7, 3, 0x3_0000_0FC0, 0x4_0000_0000, ar_pct=60, r_lat=(1, 40), ds_pct=55,
                done_lat=80, b_lat=(1, 40), cons_lag=(0, 60), free_order=1)

        # Full completion ring: software frees each entry late
        jobs = [Job(rng, legal_desc(rng, c_max=2)) if k % 4 else Job(rng, rng.choice(bad).desc)
                for k in range(20)]
        wr.test("cmpl_full", jobs, 16, 2, 0x5_0000, 0x6_0000, done_lat=10, cons_lag=(100, 200))
        jobs = [Job(rng, legal_desc(rng, c_max=2)) if k % 3 else Job(rng, rng.choice(bad).desc)
                for k in range(24)]
        wr.test("cmpl_full_four", jobs, 16, 5, 0x5_1000, 0x6_1000, done_lat=5, b_lat=(30, 60),
                cons_lag=(150, 250))

        # Completion write errors, back to back and on a desc_err entry
        jobs = [Job(rng, legal_desc(rng, c_max=3), bresp_err=int(k in (1, 2, 5, 9))) for k in range(8)]
        jobs += [Job(rng, bad[0].desc, bresp_err=1), Job(rng, legal_desc(rng, c_max=3), bresp_err=0),
                 Job(rng, legal_desc(rng, c_max=3), **flags(1, 1, 1))]
        wr.test("cmpl_write_err", jobs, 4, 4, 0x7_0000, 0x8_0000)

        # Descriptor read error halts the ring after a wrap
        jobs = [Job(rng, legal_desc(rng, c_max=3), rresp_err=int(k == 6)) for k in range(14)]
        wr.test("desc_read_err", jobs, 4, 8, 0x9_0000, 0xA_0000, r_lat=(10, 30))
        jobs = [Job(rng, legal_desc(rng, c_max=3), rresp_err=int(k == 0)) for k in range(5)]
        wr.test("desc_read_err_first", jobs, 8, 8, 0x9_1000, 0xA_1000)

        # Encode soft reset with descriptor reads outstanding, and with completion writes outstanding
        jobs = [Job(rng, legal_desc(rng, c_max=4)) if k % 5 else Job(rng, rng.choice(bad).desc)
                for k in range(20)]
        wr.test("srst_fetch", jobs, 6, 8, 0xB_0000, 0xC_0000, r_lat=(40, 90), reset_kind=1, reset_at=7)
        jobs = [Job(rng, legal_desc(rng, c_max=4)) if k % 4 else Job(rng, rng.choice(bad).desc)
                for k in range(20)]
        wr.test("srst_cmpl", jobs, 8, 4, 0xB_1000, 0xC_1000, done_lat=10, b_lat=(40, 90), reset_kind=2,
                reset_at=5)

        # Hard reset in mid-traffic
        jobs = [Job(rng, legal_desc(rng, c_max=4), **flags(0.3, 0.3)) for _ in range(16)]
        wr.test("hard_reset", jobs, 8, 8, 0xD_0000, 0xE_0000, r_lat=(20, 40), b_lat=(10, 30), reset_kind=3,
                reset_at=8)

    s = wr.stats
    print(f"gen: {s['tests']} tests, {s['jobs']} descriptors, {s['illegal']} illegal, "
          f"{s['blocks']} code blocks in {path}")


if __name__ == "__main__":
    main()
