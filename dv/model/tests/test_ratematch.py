# Rate recovery against py3gpp's nrRateRecoverLDPC and _rateRecover

import numpy as np
import pytest
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import _rateRecover, nrRateRecoverLDPC

from ym_model import ratematch
from ym_model.derive import derive
from ym_model.descriptor import Descriptor
from ym_model.transmit import MODULATION, encode_tb, rate_match_tb

# Rates that make nrDLSCHInfo choose the graph under test
GRAPH_RATE = {1: 0.9, 2: 0.2}


def _random_job(rng, bg, rv, qm, nl, lbrm=False, repeat=False):
    while True:
        A = 8 * int(rng.integers(40 if bg == 1 else 3, 1200 if bg == 1 else 500))
        desc = Descriptor(tag=1, bg2=bg - 1, tbs=A, qm=qm, nl=nl, rv=rv, max_iter=4, g=qm * nl)
        p = derive(desc)
        if p.zc > 96:
            continue
        if lbrm:
            desc.lbrm = 1
            desc.tbs_lbrm = int(rng.integers(p.K * p.C * 2 // 3 + 1, p.N * p.C))
        step = qm * nl
        if repeat:
            G = step * int(rng.integers(p.N * p.C // step + 1, 3 * p.N * p.C // step))
        else:
            G = step * int(rng.integers(max(1, p.K * p.C // (2 * step)), p.N * p.C // step))
        desc.g = G
        p = derive(desc)
        buffer_len = p.Ncb - p.fillers_below_ncb
        # py3gpp fails when a repeated E is an exact multiple of the buffer
        if any(e > buffer_len and e % buffer_len == 0 for e in p.E_list):
            continue
        if A <= 292 and bg == 1:
            continue
        return desc, p


def _compare_block(ours, ref, p):
    """py3gpp marks fillers with inf; ours holds 0 there."""
    filler = np.isinf(ref)
    expect_filler = np.zeros(len(ref), dtype=bool)
    expect_filler[p.filler_lo:p.filler_hi] = True
    assert np.array_equal(filler, expect_filler)
    ref = np.where(filler, 0, ref)
    assert np.all(ref[p.Ncb:] == 0)
    assert np.array_equal(ours, ref[:p.Ncb].astype(np.int64))


def _recover_all(p, llrs, qm):
    out, offset = [], 0
    for r in range(p.C):
        soft, rx_map = ratematch.rate_recover(p, llrs[offset:offset + p.E(r)], qm)
        out.append(soft.astype(np.int64))
        offset += p.E(r)
    return out


@pytest.mark.parametrize("bg", [1, 2])
@pytest.mark.parametrize("qm", [1, 2, 4, 6, 8])
@pytest.mark.parametrize("rv", [0, 1, 2, 3])
def test_public_rate_recover(bg, qm, rv):
    rng = np.random.default_rng(bg * 100 + qm * 10 + rv)
    for trial in range(4):
        nl = int(rng.integers(1, 5))
        desc, p = _random_job(rng, bg, rv, qm, nl, repeat=trial == 3)
        reps = max(-(-e // (p.Ncb - p.fillers_below_ncb)) for e in p.E_list)
        bound = max(1, 127 // reps)
        llrs = rng.integers(-bound, bound + 1, p.G)
        if trial == 3:
            assert max(p.E_list) > p.Ncb - p.fillers_below_ncb
        ref = nrRateRecoverLDPC(llrs.astype(float), p.A, GRAPH_RATE[bg], rv, MODULATION[qm], nl, p.C)
        ours = _recover_all(p, llrs, qm)
        for r in range(p.C):
            _compare_block(ours[r], ref[:, r], p)


@pytest.mark.parametrize("bg", [1, 2])
@pytest.mark.parametrize("rv", [0, 1, 2, 3])
def test_limited_buffer(bg, rv):
    rng = np.random.default_rng(50 + bg * 4 + rv)
    for trial in range(6):
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        desc, p = _random_job(rng, bg, rv, qm, 1, lbrm=True, repeat=trial >= 4)
        assert p.Ncb <= p.N
        reps = max(-(-e // (p.Ncb - p.fillers_below_ncb)) for e in p.E_list)
        bound = max(1, 127 // reps)
        llrs = rng.integers(-bound, bound + 1, p.G)
        if trial >= 4:
            assert max(p.E_list) > p.Ncb - p.fillers_below_ncb
        info = {"K": p.K, "Zc": p.zc, "F": p.F, "N": p.N}
        ours = _recover_all(p, llrs, qm)
        offset = 0
        for r in range(p.C):
            ref = _rateRecover(llrs[offset:offset + p.E(r)].astype(float), info, p.k0, p.Ncb, qm)
            offset += p.E(r)
            _compare_block(ours[r], ref, p)


@pytest.mark.parametrize("bg", [1, 2])
def test_rate_match_matches_py3gpp(bg):
    rng = np.random.default_rng(9 + bg)
    for rv in range(4):
        for qm in (1, 2, 4, 6, 8):
            desc, p = _random_job(rng, bg, rv, qm, 1, repeat=qm == 8)
            bits = rng.integers(0, 2, p.A)
            _, coded = encode_tb(bits, bg)
            ref = nrRateMatchLDPC(coded, p.G, rv, MODULATION[qm], 1)
            ours = np.concatenate([ratematch.rate_match(coded[:, r], p, p.E(r), qm) for r in range(p.C)])
            assert np.array_equal(ours, ref)
            assert not np.any(ours < 0)


@pytest.mark.parametrize("bg", [1, 2])
def test_recovered_signs_match_code_bits(bg):
    rng = np.random.default_rng(30 + bg)
    for rv in range(4):
        desc, p = _random_job(rng, bg, rv, 4, 2, lbrm=rv == 3)
        bits = rng.integers(0, 2, p.A)
        _, coded = encode_tb(bits, bg)
        tx = rate_match_tb(coded, p, desc)
        ours = _recover_all(p, np.where(tx == 1, -1, 1), desc.qm)
        for r in range(p.C):
            seen = ours[r] != 0
            assert np.array_equal(ours[r][seen] < 0, coded[:p.Ncb, r][seen] == 1)


def test_repetition_saturates_in_segment_order():
    # Three passes over a small buffer with large values: order changes the sums
    desc = Descriptor(tag=1, bg2=1, tbs=8, g=560, qm=4, max_iter=4)
    p = derive(desc)
    assert 2 * (p.Ncb - p.fillers_below_ncb) < desc.g
    rng = np.random.default_rng(12)
    y = rng.integers(-127, 128, desc.g)
    soft, _ = ratematch.rate_recover(p, y, desc.qm)
    ye = ratematch.deinterleave(y, desc.qm)
    pos = ratematch.positions(p, desc.g)
    expect = np.zeros(p.Ncb, dtype=np.int64)
    for e in ratematch.segment_order(desc.g, desc.qm):
        expect[pos[e]] = max(-127, min(127, expect[pos[e]] + int(ye[e])))
    assert np.array_equal(soft, expect)
    plain = np.zeros(p.Ncb, dtype=np.int64)
    for e in range(desc.g):
        plain[pos[e]] = max(-127, min(127, plain[pos[e]] + int(ye[e])))
    assert not np.array_equal(plain, expect)


def test_segment_order():
    order = ratematch.segment_order(8 * 150, 8)
    rows = 150
    assert sorted(order.tolist()) == list(range(1200))
    assert order[:64].tolist() == list(range(64))
    assert order[64:128].tolist() == list(range(rows, rows + 64))
    assert order[8 * 64] == 64
    tail = order[-22:]
    assert tail.tolist() == list(range(7 * rows + 128, 8 * rows))


def test_scaling():
    x = np.array([-128, -127, -1, 0, 1, 5, 127])
    assert ratematch.scale_llrs(x, 32).tolist() == [-127, -127, -1, 0, 1, 5, 127]
    assert ratematch.scale_llrs(x, 16).tolist() == [-64, -63, 0, 0, 1, 3, 64]
    assert ratematch.scale_llrs(x, 255).tolist() == [-127, -127, -8, 0, 8, 40, 127]
