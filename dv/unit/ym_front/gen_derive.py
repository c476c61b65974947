#!/usr/bin/env python3
"""Random descriptors and their expected derivation for the ym_front testbench.

Segmentation (C, K', Zc) comes from py3gpp's nrDLSCHInfo; Ncb, k0, E and the
illegal-field rules follow the interface specification.
"""

import argparse
import os
import random
import sys

from py3gpp.nrDLSCHInfo import nrDLSCHInfo, getCBSInfo, getZarray

MAX_CB = 152
E_LIMIT = (1 << 24) - 1
RV_FRACTION = {False: [0, 17, 33, 56], True: [0, 13, 25, 43]}


def set_index(zc):
    """Set index iLS of a lifting size, from py3gpp's table of TS 38.212 Table 5.3.2-1."""
    matches = [i for i, sizes in enumerate(getZarray()) if zc in sizes]
    assert len(matches) == 1, zc
    return matches[0]


def segment(tbs, bg2):
    """C, K' and Zc from py3gpp, forcing the descriptor's base graph."""
    big = tbs > 3824
    b = tbs + (24 if big else 16)
    if bg2:
        info = nrDLSCHInfo(tbs, 0.2)
    elif tbs > 292:
        info = nrDLSCHInfo(tbs, 0.9)
    else:
        info = None
    if info is not None:
        assert info["BGN"] == (2 if bg2 else 1)
        c, zc, kprime = int(info["C"]), int(info["Zc"]), int(info["K"] - info["F"])
    else:
        cbs = getCBSInfo(b, 1)
        c, zc, kprime = int(cbs["C"]), int(cbs["Zc"]), int(cbs["K"] - cbs["F"])
    return b, c, kprime, zc


def derive(d, z_max, compand_ok):
    """Expected record of a descriptor dict, or None for a descriptor error."""
    qm, nl, tbs, g = d["qm"], d["nl"], d["tbs"], d["g"]
    if qm not in (1, 2, 4, 6, 8) or not 1 <= nl <= 4:
        return None
    if tbs == 0 or tbs % 8 or g == 0 or g % (qm * nl):
        return None
    if d["max_iter"] == 0 or d["pre_iter"] == 3 or d["out_addr"] % 64:
        return None
    if d["harq_en"] and d["harq_addr"] % 64:
        return None
    if d["compand"] and not compand_ok:
        return None
    if d["lbrm"] and d["tbs_lbrm"] == 0:
        return None
    if d["budget_en"] and not 1 <= d["min_iter"] <= d["max_iter"]:
        return None
    if d["soft_en"] and d["soft_addr"] % 64:
        return None
    bg2 = bool(d["bg2"])
    b = tbs + (24 if tbs > 3824 else 16)
    kcb = 3840 if bg2 else 8448
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    if c > MAX_CB:
        return None
    bprime = b if c == 1 else b + 24 * c
    if bprime % c:
        return None
    b_chk, c_ref, kprime, zc = segment(tbs, bg2)
    assert b_chk == b and c_ref == c and kprime == bprime // c
    if bg2 and kprime > 3840:
        return None
    if zc > z_max:
        return None
    gp = g // (qm * nl)
    if gp < c:
        return None
    e_lo = qm * nl * (gp // c)
    e_hi = qm * nl * (-(-gp // c))
    if e_hi > E_LIMIT:
        return None
    n = (50 if bg2 else 66) * zc
    ncb = min(n, (3 * d["tbs_lbrm"]) // (2 * c)) if d["lbrm"] else n
    k0 = (RV_FRACTION[bg2][d["rv"]] * ncb // n) * zc
    return {
        "num_cb": c, "kprime": kprime, "zc": zc, "ils": set_index(zc), "ncb": ncb, "k0": k0,
        "e_lo": e_lo, "e_hi": e_hi, "num_lo": c - gp % c, "tb_crc24": int(tbs > 3824),
    }


def legal_tbs(rng, bg2):
    """A transport-block size whose B' divides evenly into C blocks."""
    kcb = 3840 if bg2 else 8448
    if rng.random() < 0.45:
        while True:
            tbs = 8 * rng.randint(1, (kcb - 16) // 8)
            b = tbs + (24 if tbs > 3824 else 16)
            if b <= kcb:
                return tbs
    c = rng.choice([2, 3, 4, 5, 7, 8, 9, 16, 31, 64, 100, 151, 152, rng.randint(2, 152)])
    for _ in range(1000):
        low = (c - 1) * (kcb - 24) // c + 1
        q = rng.randint(low, kcb - 24)
        if (c * q) % 8 == 0:
            tbs = c * q - 24
            if tbs > 3824 and -(-(tbs + 24) // (kcb - 24)) == c:
                return tbs
    return 8


def make_descriptor(rng, compand_ok, z_max=384):
    bg2 = rng.random() < 0.5
    tbs = legal_tbs(rng, bg2)
    if z_max < 384 and rng.random() < 0.6:
        # Keep K' within the smallest Kb times Z_MAX so that the job stays legal
        kb = 6 if bg2 else 22
        tbs = 8 * rng.randint(1, max(1, (kb * z_max - 24) // 8))
    qm = rng.choice([1, 2, 4, 6, 8])
    nl = rng.randint(1, 4)
    b = tbs + (24 if tbs > 3824 else 16)
    kcb = 3840 if bg2 else 8448
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    e_per_block = rng.choice([rng.randint(1, 200), rng.randint(200, 30000)])
    gp = max(c, c * e_per_block // (qm * nl) + rng.randint(0, c - 1))
    max_iter = rng.randint(1, 63)
    budget_en = rng.randint(0, 1)
    # Without the budget min_iter is ignored, so any value stays legal
    min_iter = rng.randint(1, max_iter) if budget_en else rng.randint(0, 63)
    soft_en = int(rng.random() < 0.4)
    return {
        "tag": rng.randint(0, 0xFFFF), "bg2": int(bg2), "ndi": rng.randint(0, 1),
        "harq_flush": rng.randint(0, 1), "harq_en": rng.randint(0, 1),
        "compand": rng.randint(0, 1) if compand_ok else 0,
        "early_term": rng.randint(0, 1), "offset_ms": rng.randint(0, 1),
        "lbrm": int(rng.random() < 0.3), "qm": qm, "nl": nl, "rv": rng.randint(0, 3),
        "pre_iter": rng.randint(0, 2), "max_iter": max_iter,
        "ms_offset": rng.randint(0, 15), "llr_scale": rng.randint(0, 255), "tbs": tbs,
        "g": gp * qm * nl,
        "tbs_lbrm": rng.choice([rng.randint(1, 4000), rng.randint(1, 1 << 20),
                                rng.randint(0, 0xFFFFFFFF)]),
        "out_addr": rng.randint(0, (1 << 58) - 1) * 64,
        "harq_addr": rng.randint(0, (1 << 58) - 1) * 64,
        "cookie": rng.randint(0, (1 << 64) - 1),
        "budget_en": budget_en, "slot": rng.randint(0, 15), "min_iter": min_iter,
        "deadline": rng.randint(0, 0xFFFFFFFF), "slot_blocks_after": rng.randint(0, 4095),
        # Without soft_en the address is ignored, so it may be unaligned
        "soft_en": soft_en, "soft_mode": rng.randint(0, 1),
        "soft_addr": rng.randint(0, (1 << 58) - 1) * 64 if soft_en else rng.randint(0, (1 << 64) - 1),
        "reserved": rng.getrandbits(16 * 8),
    }


def widest_descriptor(rng, compand_ok):
    """A legal BG1 job of 152 code blocks with the budget on."""
    kcb = 8448
    while True:
        q = rng.randint(151 * (kcb - 24) // 152 + 1, kcb - 24)
        tbs = 152 * q - 24
        if tbs % 8 == 0:
            break
    d = make_descriptor(rng, compand_ok)
    d.update({"bg2": 0, "tbs": tbs, "qm": 2, "nl": 1, "g": 2 * 152 * 100, "lbrm": 0,
              "budget_en": 1, "max_iter": 8, "min_iter": 2})
    assert derive(d, 384, compand_ok)["num_cb"] == MAX_CB
    return d


def lift_sizes():
    return sorted(z for sizes in getZarray() for z in sizes)


def single_block_zc(tbs, bg2):
    """Zc of a one-block transport block, or None when it needs several blocks."""
    b = tbs + (24 if tbs > 3824 else 16)
    if b > (3840 if bg2 else 8448):
        return None
    if not bg2:
        kb = 22
    else:
        kb = 10 if b > 640 else 9 if b > 560 else 8 if b > 192 else 6
    return min(z for z in lift_sizes() if kb * z >= b)


def sweep_descriptors(rng, compand_ok):
    """One single-block descriptor for every lifting size that each graph can reach."""
    found = {}
    for bg2 in (0, 1):
        for tbs in range(8, 8449, 8):
            zc = single_block_zc(tbs, bg2)
            if zc is not None:
                found.setdefault((bg2, zc), []).append(tbs)
    sweep = []
    for bg2 in (0, 1):
        for zc in lift_sizes():
            if (bg2, zc) not in found:
                continue
            d = make_descriptor(rng, compand_ok)
            d["bg2"] = bg2
            d["tbs"] = rng.choice(found[(bg2, zc)])
            sweep.append((d, zc))
    return sweep


def make_illegal(rng, d, z_max, kind=None):
    if kind is None:
        kind = rng.randint(0, 18)
    if kind == 0:
        d["qm"] = rng.choice([0, 3, 5, 7, 9, 10, 15])
    elif kind == 1:
        d["nl"] = rng.choice([0, 5, 6, 7])
    elif kind == 2:
        d["tbs"] = 0
    elif kind == 3:
        d["tbs"] = d["tbs"] | rng.randint(1, 7)
    elif kind == 4:
        d["g"] = 0
    elif kind == 5:
        d["g"] = d["g"] + rng.randint(1, d["qm"] * d["nl"] - 1) if d["qm"] * d["nl"] > 1 else 0
    elif kind == 6:
        d["max_iter"] = 0
    elif kind == 7:
        d["pre_iter"] = 3
    elif kind == 8:
        d["out_addr"] |= rng.randint(1, 63)
    elif kind == 9:
        d["harq_en"] = 1
        d["harq_addr"] |= rng.randint(1, 63)
    elif kind == 10:
        d["lbrm"] = 1
        d["tbs_lbrm"] = 0
    elif kind == 11:
        d["tbs"] = 8 * rng.randint(200000, (1 << 21) - 1)
    elif kind == 12:
        # B' not a multiple of C
        bg2 = bool(d["bg2"])
        kcb = 3840 if bg2 else 8448
        while True:
            tbs = 8 * rng.randint(3825 // 8 + 1, MAX_CB * (kcb - 24) // 8 - 3)
            b = tbs + 24
            c = -(-b // (kcb - 24))
            if c > 1 and b % c:
                d["tbs"] = tbs
                break
    elif kind == 13:
        d["g"] = d["qm"] * d["nl"] * rng.randint(1 << 24, (1 << 26))
        d["tbs"] = 8 * rng.randint(1, 400)
    elif kind == 14:
        d["g"] = d["qm"] * d["nl"] * rng.randint(1, 3)
        d["tbs"] = 8 * rng.randint(10000, 100000)
    elif kind == 15:
        d["compand"] = 1
    elif kind == 17:
        d["budget_en"] = 1
        if d["max_iter"] < 63 and rng.random() < 0.5:
            d["min_iter"] = rng.randint(d["max_iter"] + 1, 63)
        else:
            d["min_iter"] = 0
    elif kind == 18:
        d["soft_en"] = 1
        d["soft_addr"] |= rng.choice([1, 32, rng.randint(1, 63)])
    else:
        d["tbs"] = 8 * rng.randint(3000, 200000) if z_max < 384 else 0
    d["tbs"] &= (1 << 24) - 1
    d["g"] &= (1 << 32) - 1
    return d


def pack_descriptor(d):
    data = bytearray(64)
    data[0:2] = d["tag"].to_bytes(2, "little")
    data[2] = (d["bg2"] | d["ndi"] << 1 | d["harq_flush"] << 2 | d["harq_en"] << 3
               | d["compand"] << 4 | d["early_term"] << 5 | d["offset_ms"] << 6 | d["lbrm"] << 7)
    data[3] = (d["qm"] & 0xF) | (d["nl"] & 0x7) << 4
    data[4] = d["rv"] | d["pre_iter"] << 4
    data[5] = d["max_iter"]
    data[6] = d["ms_offset"]
    data[7] = d["llr_scale"]
    data[8:12] = d["tbs"].to_bytes(4, "little")
    data[12:16] = d["g"].to_bytes(4, "little")
    data[16:20] = d["tbs_lbrm"].to_bytes(4, "little")
    data[24:32] = d["out_addr"].to_bytes(8, "little")
    data[32:40] = d["harq_addr"].to_bytes(8, "little")
    data[40:48] = d["cookie"].to_bytes(8, "little")
    # Reserved bits of bytes 48 to 55 carry noise, which the block must ignore
    data[48:56] = d["reserved"].to_bytes(16, "little")[:8]
    data[20:24] = d["deadline"].to_bytes(4, "little")
    data[48] = (data[48] & 0x0E) | d["budget_en"] | d["slot"] << 4
    data[49] = (data[49] & 0xC0) | d["min_iter"]
    data[50] = d["slot_blocks_after"] & 0xFF
    data[51] = (data[51] & 0xF0) | d["slot_blocks_after"] >> 8
    data[52] = (data[52] & 0xFC) | d["soft_en"] | d["soft_mode"] << 1
    # Bits 3:0 of byte 53 name the job's HARQ cell, 0 for the window that covers everything
    data[53] &= 0xF0
    data[56:64] = d["soft_addr"].to_bytes(8, "little")
    return int.from_bytes(data, "little")


def pack_expect(r):
    if r is None:
        return 1 << 121
    fields = [(0, 1), (r["num_cb"], 8), (r["kprime"], 14), (r["zc"], 9), (r["ils"], 3),
              (r["ncb"], 15), (r["k0"], 15), (r["e_lo"], 24), (r["e_hi"], 24),
              (r["num_lo"], 8), (r["tb_crc24"], 1)]
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=600)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--zmax", type=int, default=384)
    parser.add_argument("--compand", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    sweep = sweep_descriptors(rng, bool(args.compand))
    if args.zmax >= 384:
        sweep.append((widest_descriptor(rng, bool(args.compand)), 384))
    assert len(sweep) <= args.count
    covered = {0: set(), 1: set()}
    legal = 0
    budgeted = 0
    budget_illegal = 0
    soft_legal = 0
    soft_illegal = 0
    with open(os.path.join(args.out, "desc.hex"), "w") as desc_file, \
         open(os.path.join(args.out, "expect.hex"), "w") as expect_file:
        for index in range(args.count):
            if index < len(sweep):
                d, zc = sweep[index]
            else:
                d = make_descriptor(rng, bool(args.compand), args.zmax)
                # Every 40th descriptor has soft_en with an unaligned soft_addr
                if index % 40 == 7:
                    d = make_illegal(rng, d, args.zmax, kind=18)
                elif rng.random() < 0.3:
                    d = make_illegal(rng, d, args.zmax)
            r = derive(d, args.zmax, bool(args.compand))
            budget_bad = d["budget_en"] and not 1 <= d["min_iter"] <= d["max_iter"]
            budget_illegal += int(budget_bad)
            budgeted += int(r is not None and d["budget_en"] == 1)
            soft_legal += int(r is not None and d["soft_en"] == 1)
            soft_illegal += int(d["soft_en"] == 1 and d["soft_addr"] % 64 != 0)
            if index < len(sweep):
                assert (r is None) == (zc > args.zmax), (d, zc)
                assert r is None or r["zc"] == zc, (r, zc)
            if r is not None:
                legal += 1
                covered[d["bg2"]].add(r["zc"])
            desc_file.write(f"{pack_descriptor(d):0128x}\n")
            expect_file.write(f"{pack_expect(r):032x}\n")
            if (index + 1) % 200 == 0:
                print(f"gen_derive: {index + 1} descriptors")
    print(f"gen_derive: {args.count} descriptors, {legal} legal, {args.count - legal} illegal")
    print(f"gen_derive: {budgeted} legal with the budget, {budget_illegal} with an illegal min_iter")
    print(f"gen_derive: {soft_legal} legal with soft_en, {soft_illegal} with an unaligned soft_addr")
    print(f"gen_derive: lifting sizes covered, {len(covered[0])} for BG1, {len(covered[1])} for BG2")
    return 0


if __name__ == "__main__":
    sys.exit(main())
