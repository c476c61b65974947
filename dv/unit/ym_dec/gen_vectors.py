#!/usr/bin/env python3
"""Decoder unit vectors: py3gpp codewords and a layered min-sum reference."""

import argparse
import os
import sys

import numpy as np
from py3gpp.nrLDPCEncode import nrLDPCEncode, _load_basegraph

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "rtl", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import ym_tables  # noqa: E402  layer order of the specification
from ym_model.soft import decode_block_soft  # noqa: E402  soft values of the reference model

LIFT = [2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 26, 28, 30, 32,
        36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160, 176,
        192, 208, 224, 240, 256, 288, 320, 352, 384]
SET_BASE = [2, 3, 5, 7, 9, 11, 13, 15]
CRC_POLY = {"24A": (24, 0x864CFB), "24B": (24, 0x800063), "16": (16, 0x1021)}


def ils_of(zc):
    for ils, a in enumerate(SET_BASE):
        z = a
        while z <= 384:
            if z == zc:
                return ils
            z *= 2
    raise ValueError(zc)


def crc_remainder(bits, name):
    width, poly = CRC_POLY[name]
    reg = 0
    top = 1 << width
    for b in bits:
        reg = (reg << 1) | int(b)
        if reg & top:
            reg ^= top | poly
    for _ in range(width):
        reg <<= 1
        if reg & top:
            reg ^= top | poly
    return reg


def crc_attach(bits, name):
    width, _ = CRC_POLY[name]
    rem = crc_remainder(list(bits), name)
    return np.concatenate([bits, [(rem >> (width - 1 - i)) & 1 for i in range(width)]])


def sat(x, limit):
    return np.clip(x, -limit, limit)


def decode(bg2, zc, ch, active_rows, offset_ms, beta, max_iter, early_term, kprime, crc,
           pre_iter=0, kernel_final=False, history=None):
    """Layered min-sum as specified for the decoder; returns (iters, crc_ok, hd).

    history, when given, collects (passed, crc_ok, hd) after every iteration.
    """
    bm = _load_basegraph(ils_of(zc), 2 if bg2 else 1).astype(int)
    kcols = 14 if bg2 else 26
    kb = 10 if bg2 else 22
    order = [r for r in ym_tables.LAYER_ORDER[bg2] if r < 4 or r in active_rows]
    core = [r for r in order if r < 4]
    # Pre-iterations on the core rows need early termination and a final kernel
    pre = pre_iter if (early_term and kernel_final) else 0
    schedule = [core] * pre + [order] * max_iter
    app = ch[:kcols].astype(int).copy()
    c2v = {}
    scale = (lambda m: np.minimum(31, np.maximum(0, m - beta))) if offset_ms else \
        (lambda m: np.minimum(31, (3 * m) >> 2))
    hd = None
    crc_ok = False
    for it, rows in enumerate(schedule, start=1):
        fail = False
        written = set()
        for row in rows:
            cols = [c for c in range(bm.shape[1]) if bm[row, c] >= 0]
            v2c = {}
            for c in cols:
                s = bm[row, c] % zc
                if c < kcols:
                    old = c2v.get((row, c), np.zeros(zc, int))
                    v2c[c] = sat(np.roll(app[c], -s) - old, 127)
                else:
                    v2c[c] = np.roll(ch[c].astype(int), -s)
            mags = np.array([np.abs(v2c[c]) for c in cols])
            negs = np.array([v2c[c] < 0 for c in cols])
            idx = np.argmin(mags, axis=0)
            min1 = mags[idx, np.arange(zc)]
            masked = mags.copy()
            masked[idx, np.arange(zc)] = 1 << 20
            min2 = masked.min(axis=0)
            sprod = np.bitwise_xor.reduce(negs, axis=0)
            s1, s2 = scale(min1), scale(min2)
            parity = np.zeros(zc, bool)
            for k, c in enumerate(cols):
                mag = np.where(idx == k, s2, s1)
                sign = sprod ^ negs[k]
                new_c2v = np.where(sign, -mag, mag)
                s = bm[row, c] % zc
                if c < kcols:
                    c2v[(row, c)] = new_c2v
                    value = sat(v2c[c] + new_c2v, 127)
                    old_hd = np.roll(app[c], -s) < 0
                    if c in written and np.any(old_hd != (value < 0)):
                        fail = True
                    written.add(c)
                    app[c] = np.roll(value, s)
                    parity ^= value < 0
                else:
                    parity ^= (v2c[c] + new_c2v) < 0
            if np.any(parity):
                fail = True
        hd = (app[:kb] < 0).astype(int)
        crc_ok = crc_remainder(hd.reshape(-1)[:kprime], crc) == 0
        if history is not None:
            history.append((not fail and crc_ok, crc_ok, hd.copy()))
        if early_term and not fail and crc_ok:
            return it, crc_ok, hd
    return len(schedule), crc_ok, hd


def make_block(rng, cfg):
    bg2, zc = cfg["bg2"], cfg["zc"]
    kb = 10 if bg2 else 22
    k = kb * zc
    crc = cfg["crc"]
    width = CRC_POLY[crc][0]
    filler = min(cfg.get("filler", 0), k - width - 2)
    kprime = k - filler
    info = rng.integers(0, 2, kprime - width)
    seg = crc_attach(info, crc)
    cbs = np.concatenate([seg, -np.ones(filler, int)]).reshape(-1, 1).astype(np.int8)
    ncols = 50 if bg2 else 66
    full = np.concatenate([seg, np.zeros(filler, int)]).reshape(kb, zc)
    if bg2 and k <= 640:
        bits = encode_small(bg2, zc, full)
    else:
        code = nrLDPCEncode(cbs, 2 if bg2 else 1)[:, 0].astype(int)
        bits = np.concatenate([np.zeros(2 * zc, int), code]).reshape(ncols + 2, zc)
        bits[:kb] = full
    check_codeword(bg2, zc, bits)
    llr = cfg["amp"] * (1 - 2 * bits) + cfg["sigma"] * rng.standard_normal(bits.shape)
    ch = np.clip(np.round(llr), -31, 31).astype(int)
    ch[:2] = 0
    flat = ch.reshape(-1)
    flat[kprime:k] = 31
    ch = flat.reshape(ncols + 2, zc)
    nrows = 42 if bg2 else 46
    active = cfg["active"]
    if active == "all":
        rows = set(range(4, nrows))
    else:
        rows = set(r for r in range(4, 4 + active))
    ext0 = 10 if bg2 else 22
    for r in range(4, nrows):
        if r not in rows:
            ch[ext0 + r] = 0
    if cfg.get("clean"):
        pass
    return ch, rows, kprime


def circulant_product(bm, zc, row, bits, cols):
    acc = np.zeros(zc, int)
    for c in cols:
        if bm[row, c] >= 0:
            acc ^= np.roll(bits[c], -(bm[row, c] % zc))
    return acc


def check_codeword(bg2, zc, bits):
    bm = _load_basegraph(ils_of(zc), 2 if bg2 else 1).astype(int)
    for row in range(bm.shape[0]):
        assert not np.any(circulant_product(bm, zc, row, bits, range(bm.shape[1]))), row


def encode_small(bg2, zc, info):
    """Encoder by elimination for lifting sizes that py3gpp does not take for BG2."""
    bm = _load_basegraph(ils_of(zc), 2 if bg2 else 1).astype(int)
    kb = info.shape[0]
    ncols = bm.shape[1]
    bits = np.zeros((ncols, zc), int)
    bits[:kb] = info
    size = 4 * zc
    h = np.zeros((size, size), int)
    rhs = np.zeros(size, int)
    for row in range(4):
        rhs[row * zc:(row + 1) * zc] = circulant_product(bm, zc, row, bits, range(kb))
        for j in range(4):
            v = bm[row, kb + j]
            if v >= 0:
                for lane in range(zc):
                    h[row * zc + lane, j * zc + (lane + v) % zc] = 1
    aug = np.concatenate([h, rhs[:, None]], axis=1)
    pivot_row = 0
    pivots = []
    for col in range(size):
        rows = np.nonzero(aug[pivot_row:, col])[0]
        if len(rows) == 0:
            continue
        r = pivot_row + rows[0]
        aug[[pivot_row, r]] = aug[[r, pivot_row]]
        for other in np.nonzero(aug[:, col])[0]:
            if other != pivot_row:
                aug[other] ^= aug[pivot_row]
        pivots.append(col)
        pivot_row += 1
    solution = np.zeros(size, int)
    for n, col in enumerate(pivots):
        solution[col] = aug[n, -1]
    bits[kb:kb + 4] = solution.reshape(4, zc)
    for row in range(4, bm.shape[0]):
        bits[kb + row] = circulant_product(bm, zc, row, bits, range(kb + 4))
    return bits


def write_hd(f, bg2, zc, hd):
    kb = 10 if bg2 else 22
    for c in range(kb):
        word = 0
        for lane in range(zc):
            word |= int(hd[c][lane]) << lane
        f.write("%x\n" % word)


def write_case(f, rng, cfg, z_max, budget=False):
    bg2, zc = cfg["bg2"], cfg["zc"]
    ch, rows, kprime = make_block(rng, cfg)
    history = []
    iters, crc_ok, hd = decode(bg2, zc, ch, rows, cfg["offset"], cfg["beta"], cfg["max_iter"],
                               cfg["et"], kprime, cfg["crc"], cfg["pre"], cfg["kfinal"], history)
    active_ext = 0
    for r in rows:
        active_ext |= 1 << (r - 4)
    num_cb = 2 if cfg["crc"] == "24B" else 1
    tb_crc24 = 1 if cfg["crc"] == "24A" else 0
    f.write("%d %d %d %d %d %d %d %d %d %d %d %d %x\n" % (
        bg2, zc, ils_of(zc), kprime, num_cb, tb_crc24, cfg["et"], cfg["offset"], cfg["beta"],
        cfg["max_iter"], cfg["pre"], int(cfg["kfinal"]), active_ext))
    ncols = 66 if not bg2 else 50
    for c in range(2, 68):
        word = 0
        if c < ncols + 2:
            for lane in range(zc):
                word |= (int(ch[c][lane]) & 63) << (6 * lane)
        f.write("%x\n" % word)
    if budget:
        # The result after every iteration, for a block that the budget may stop anywhere
        f.write("%d\n" % len(history))
        for passed, ok, bits in history:
            f.write("%d %d\n" % (int(passed), int(ok)))
            write_hd(f, bg2, zc, bits)
    else:
        f.write("%d %d\n" % (iters, int(crc_ok)))
        write_hd(f, bg2, zc, hd)
    return iters, crc_ok


def case_adder(base, z_max, cases):
    """Return a function that appends base updated by its keywords, when Zc fits z_max."""
    def add(**kw):
        c = dict(base)
        c.update(kw)
        if c["zc"] <= z_max:
            cases.append(c)
    return add


def case_list(z_max, long_run):
    base = dict(offset=0, beta=1, et=0, max_iter=6, filler=0, crc="24B", amp=8, sigma=7, pre=0,
                kfinal=0)
    cases = []
    add = case_adder(base, z_max, cases)
    # throughput shape, back to back
    for _ in range(2):
        add(bg2=0, zc=384, active=1, max_iter=6, sigma=4, amp=10)
    add(bg2=0, zc=384, active="all", max_iter=2, sigma=9)
    add(bg2=0, zc=384, active=1, et=1, max_iter=8, sigma=0.01, amp=12)
    add(bg2=1, zc=208, active=8, et=1, offset=1, beta=2, max_iter=10, filler=30, crc="16",
        sigma=6)
    add(bg2=0, zc=15, active="all", et=1, max_iter=12, crc="24A", filler=20, sigma=7)
    add(bg2=1, zc=2, active="all", et=0, offset=1, beta=1, max_iter=4, crc="16", filler=4,
        sigma=3)
    add(bg2=0, zc=2, active=6, et=1, max_iter=5, crc="16", sigma=2)
    add(bg2=1, zc=15, active=3, et=1, max_iter=3, crc="24B", sigma=40, amp=2)
    add(bg2=0, zc=208, active=20, et=1, offset=1, beta=3, max_iter=6, crc="24A", filler=100,
        sigma=6)
    add(bg2=1, zc=384, active=0, et=0, max_iter=2, crc="24B", sigma=3)
    # pre-iterations of kernel early start
    add(bg2=0, zc=384, active=1, et=1, max_iter=6, pre=2, kfinal=1, sigma=0.01, amp=12)
    add(bg2=0, zc=64, active=10, et=1, max_iter=8, pre=2, kfinal=1, sigma=5)
    for _ in range(2):
        add(bg2=0, zc=64, active=4, et=1, max_iter=6, pre=2, kfinal=1, sigma=2)
    add(bg2=1, zc=2, active="all", et=1, max_iter=3, pre=2, kfinal=1, crc="16", filler=4,
        sigma=9)
    add(bg2=1, zc=30, active=6, et=1, max_iter=6, pre=2, kfinal=1, crc="24A", sigma=12, amp=4)
    add(bg2=0, zc=15, active="all", et=1, max_iter=4, pre=1, kfinal=1, offset=1, beta=2,
        sigma=6)
    add(bg2=1, zc=104, active=4, et=1, max_iter=5, pre=2, kfinal=0, sigma=5)
    add(bg2=0, zc=52, active=8, et=0, max_iter=3, pre=2, kfinal=1, sigma=5)
    add(bg2=1, zc=384, active=0, et=1, max_iter=4, pre=2, kfinal=1, sigma=6)
    if long_run:
        for zc in (16, 48, 96, 176, 256, 352):
            for bg2 in (0, 1):
                add(bg2=bg2, zc=zc, active="all" if zc < 100 else 12, et=1, max_iter=8,
                    crc="24B", sigma=6, offset=bg2, beta=2)
    return cases


def budget_case_list(z_max):
    """Blocks for the iteration budget: noisy enough that no iteration passes early."""
    base = dict(offset=0, beta=1, et=0, filler=0, crc="24B", amp=8, sigma=7, pre=0, kfinal=0)
    cases = []
    add = case_adder(base, z_max, cases)
    add(bg2=0, zc=384, active=1, max_iter=6, sigma=9)
    add(bg2=0, zc=384, active="all", max_iter=4, sigma=11)
    add(bg2=0, zc=64, active=10, et=1, max_iter=6, pre=2, kfinal=1, sigma=14)
    add(bg2=1, zc=208, active=8, offset=1, beta=2, max_iter=5, crc="16", filler=30, sigma=12)
    return cases


def first_iter_case_list(z_max):
    """Blocks that end in their first iteration on a last layer of three circulants (BG2 row
    37, or BG1 row 4 after the core rows), with the result after every iteration."""
    base = dict(offset=0, beta=1, et=0, filler=0, crc="24B", amp=8, sigma=7, pre=0, kfinal=0)
    cases = []
    add = case_adder(base, z_max, cases)
    # max_iter 1 on error-free input, K' 56 at Zc 10
    add(bg2=1, zc=10, active="all", et=1, max_iter=1, crc="16", filler=44, sigma=0.01, amp=12)
    # noisy, for a budget stop after min_iter 1
    add(bg2=1, zc=10, active="all", max_iter=4, crc="16", filler=44, sigma=12)
    add(bg2=0, zc=16, active=1, et=1, max_iter=1, crc="24A", sigma=5)
    # a plain block to follow
    add(bg2=1, zc=20, active=4, max_iter=2, crc="24B", sigma=5)
    return cases


def soft_case_list(z_max):
    """soft_en blocks in both modes. budget is (min_iter, deadline) with deadline "far" or
    "past", or None; a past deadline stops the block after exactly min_iter iterations."""
    base = dict(offset=0, beta=1, et=0, filler=0, crc="24B", amp=8, sigma=7, pre=0, kfinal=0,
                budget=None)
    cases = []
    add = case_adder(base, z_max, cases)
    # throughput shape, and every extension row with early termination
    add(bg2=0, zc=384, active=1, max_iter=6, sigma=4, amp=10, mode=0)
    add(bg2=0, zc=384, active="all", et=1, max_iter=6, sigma=5, mode=1)
    add(bg2=0, zc=384, active="all", et=1, max_iter=4, sigma=0.01, amp=12, mode=0)
    add(bg2=1, zc=208, active=8, et=1, offset=1, beta=2, max_iter=10, filler=30, crc="16",
        sigma=6, mode=1)
    add(bg2=0, zc=208, active=20, et=1, max_iter=3, crc="24A", filler=100, sigma=14, mode=0)
    add(bg2=0, zc=2, active=6, et=1, max_iter=5, crc="16", sigma=2, mode=0)
    add(bg2=1, zc=2, active="all", et=0, offset=1, beta=1, max_iter=4, crc="16", filler=4,
        sigma=3, mode=1)
    # a pass in a pre-iteration, and pre-iterations that fail
    add(bg2=0, zc=64, active=4, et=1, max_iter=6, pre=2, kfinal=1, sigma=0.01, amp=12, mode=0)
    add(bg2=0, zc=64, active=10, et=1, max_iter=8, pre=2, kfinal=1, sigma=5, mode=1)
    add(bg2=1, zc=15, active=3, et=1, max_iter=3, crc="24B", sigma=40, amp=2, mode=1)
    # iterations that end on a core row, the longest wait for a verdict
    add(bg2=0, zc=384, active=0, et=1, max_iter=4, sigma=12, mode=0)
    # iteration budget
    add(bg2=0, zc=384, active=1, max_iter=6, sigma=9, mode=1, budget=(2, "far"))
    add(bg2=0, zc=384, active=1, max_iter=6, sigma=9, mode=0, budget=(2, "past"))
    add(bg2=0, zc=384, active="all", et=1, max_iter=4, sigma=11, mode=0, budget=(1, "far"))
    return cases


def write_soft_case(f, rng, cfg):
    bg2, zc = cfg["bg2"], cfg["zc"]
    ch, rows, kprime = make_block(rng, cfg)
    history = []
    iters, crc_ok, hd = decode(bg2, zc, ch, rows, cfg["offset"], cfg["beta"], cfg["max_iter"],
                               cfg["et"], kprime, cfg["crc"], cfg["pre"], cfg["kfinal"], history)
    count = None
    min_iter, deadline = 0, "none"
    if cfg["budget"] is not None:
        min_iter, deadline = cfg["budget"]
        if deadline == "past":
            count = min_iter
            _, crc_ok, hd = history[count - 1]
            iters = count
    result, soft = decode_block_soft(bg2 + 1, zc, ch, rows, kprime=kprime, crc_kind=cfg["crc"],
                                     offset_ms=cfg["offset"], ms_offset=cfg["beta"],
                                     max_iter=cfg["max_iter"], early_term=cfg["et"],
                                     pre_iter=cfg["pre"], kernel_final=cfg["kfinal"],
                                     keep="last" if count is None else "all")
    if count is None and result.iters != iters:
        raise SystemExit("model and unit reference disagree on the iterations of a soft block")
    columns = soft.columns(cfg["mode"], count)
    active_ext = 0
    for r in rows:
        active_ext |= 1 << (r - 4)
    num_cb = 2 if cfg["crc"] == "24B" else 1
    tb_crc24 = 1 if cfg["crc"] == "24A" else 0
    f.write("%d %d %d %d %d %d %d %d %d %d %d %d %x\n" % (
        bg2, zc, ils_of(zc), kprime, num_cb, tb_crc24, cfg["et"], cfg["offset"], cfg["beta"],
        cfg["max_iter"], cfg["pre"], int(cfg["kfinal"]), active_ext))
    ncols = 66 if not bg2 else 50
    for c in range(2, 68):
        word = 0
        if c < ncols + 2:
            for lane in range(zc):
                word |= (int(ch[c][lane]) & 63) << (6 * lane)
        f.write("%x\n" % word)
    f.write("%d %d %d\n" % (cfg["mode"], min_iter, {"none": 0, "far": 1, "past": 2}[deadline]))
    stop = count is not None and count < cfg["max_iter"] and not history[count - 1][0]
    f.write("%d %d %d\n" % (iters, int(crc_ok), int(stop)))
    write_hd(f, bg2, zc, hd)
    f.write("%d\n" % len(columns))
    for col, values in columns:
        word = 0
        for lane in range(zc):
            word |= (int(values[lane]) & 255) << (8 * lane)
        f.write("%d %x\n" % (col, word))
    return iters, crc_ok, len(columns)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out_dir")
    ap.add_argument("--z-max", type=int, default=384)
    ap.add_argument("--long", action="store_true")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = case_list(args.z_max, args.long)
    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "vectors.txt"), "w") as f:
        f.write("%d\n" % len(cases))
        for n, cfg in enumerate(cases):
            iters, ok = write_case(f, rng, cfg, args.z_max)
            print("case %2d: bg%d zc %3d active %s et %d pre %d kernel final %d -> iterations %d "
                  "crc_ok %d" % (n, 2 if cfg["bg2"] else 1, cfg["zc"], cfg["active"], cfg["et"],
                                 cfg["pre"], cfg["kfinal"], iters, ok))
    cases = budget_case_list(args.z_max)
    with open(os.path.join(args.out_dir, "budget.txt"), "w") as f:
        f.write("%d\n" % len(cases))
        for n, cfg in enumerate(cases):
            iters, ok = write_case(f, rng, cfg, args.z_max, budget=True)
            print("budget case %d: bg%d zc %3d active %s et %d pre %d max %d -> iterations %d "
                  "crc_ok %d" % (n, 2 if cfg["bg2"] else 1, cfg["zc"], cfg["active"], cfg["et"],
                                 cfg["pre"], cfg["max_iter"], iters, ok))
    cases = soft_case_list(args.z_max)
    with open(os.path.join(args.out_dir, "soft.txt"), "w") as f:
        f.write("%d\n" % len(cases))
        for n, cfg in enumerate(cases):
            iters, ok, cols = write_soft_case(f, rng, cfg)
            print("soft case %2d: bg%d zc %3d active %s et %d pre %d mode %d budget %s -> iterations "
                  "%d crc_ok %d, %d drained columns" % (n, 2 if cfg["bg2"] else 1, cfg["zc"],
                                                       cfg["active"], cfg["et"], cfg["pre"],
                                                       cfg["mode"], cfg["budget"], iters, ok, cols))
    cases = first_iter_case_list(args.z_max)
    with open(os.path.join(args.out_dir, "first_iter.txt"), "w") as f:
        f.write("%d\n" % len(cases))
        for n, cfg in enumerate(cases):
            iters, ok = write_case(f, rng, cfg, args.z_max, budget=True)
            print("first-iteration case %d: bg%d zc %3d active %s et %d max %d -> iterations %d "
                  "crc_ok %d" % (n, 2 if cfg["bg2"] else 1, cfg["zc"], cfg["active"], cfg["et"],
                                 cfg["max_iter"], iters, ok))


if __name__ == "__main__":
    main()
