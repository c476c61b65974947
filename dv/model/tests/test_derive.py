# Derivation, descriptor and CRC checks against py3gpp

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo, nrDLSCHInfo

from ym_model import crc, tables
from ym_model.derive import code_block_geometry, derive
from ym_model.descriptor import Descriptor


def _sizes(seed, count):
    rng = np.random.default_rng(seed)
    small = 8 * rng.integers(1, 500, count // 2)
    large = 8 * rng.integers(500, 160000, count // 2)
    return sorted(set(int(a) for a in np.r_[small, large]))


@pytest.mark.parametrize("bg", [1, 2])
def test_geometry_matches_py3gpp(bg):
    checked = 0
    for A in _sizes(bg, 400):
        geo = code_block_geometry(bg, A)
        if geo["C"] > 152:
            continue
        ref = getCBSInfo(geo["B"], bg)
        assert (geo["C"], geo["zc"], geo["K"], geo["F"]) == (ref["C"], ref["Zc"], ref["K"], ref["F"]), A
        checked += 1
    print(f"BG{bg}: {checked} sizes agree with getCBSInfo")


def test_dlsch_info_matches():
    # Rates that make nrDLSCHInfo pick the graph under test
    for A in _sizes(7, 200):
        for bg, rate in ((1, 0.9), (2, 0.2)):
            if bg == 1 and A <= 292:
                continue
            info = nrDLSCHInfo(A, rate)
            assert info["BGN"] == bg
            geo = code_block_geometry(bg, A)
            assert geo["L"] == info["L"] and geo["C"] == info["C"]
            assert geo["zc"] == info["Zc"] and geo["F"] == info["F"] and geo["N"] == info["N"]


def test_lifting_sets():
    assert len(tables.LIFT_SIZES) == 51
    for ils, sizes in enumerate(tables.LIFT_SETS):
        for z in sizes:
            assert tables.set_index(z) == ils


@pytest.mark.parametrize("kind", ["24A", "24B", "16"])
def test_crc_matches_py3gpp(kind):
    rng = np.random.default_rng(3)
    for length in (1, 7, 8, 40, 333, 8424):
        bits = rng.integers(0, 2, length)
        ours = crc.attach(bits, kind)
        ref = nrCRCEncode(bits, kind)[:, 0]
        assert np.array_equal(ours, ref)
        assert crc.check(ours, kind)
        ours[length // 2] ^= 1
        assert not crc.check(ours, kind)


def test_descriptor_round_trip():
    rng = np.random.default_rng(4)
    for _ in range(200):
        desc = Descriptor(
            tag=int(rng.integers(0, 1 << 16)), bg2=int(rng.integers(0, 2)), ndi=int(rng.integers(0, 2)),
            harq_flush=int(rng.integers(0, 2)), harq_en=int(rng.integers(0, 2)),
            compand=int(rng.integers(0, 2)), early_term=int(rng.integers(0, 2)),
            offset_ms=int(rng.integers(0, 2)), lbrm=int(rng.integers(0, 2)), qm=int(rng.integers(0, 16)),
            nl=int(rng.integers(0, 8)), rv=int(rng.integers(0, 4)), pre_iter=int(rng.integers(0, 4)),
            max_iter=int(rng.integers(0, 64)), ms_offset=int(rng.integers(0, 16)),
            llr_scale=int(rng.integers(0, 256)), tbs=int(rng.integers(0, 1 << 24)),
            g=int(rng.integers(0, 1 << 32)), tbs_lbrm=int(rng.integers(0, 1 << 32)),
            out_addr=int(rng.integers(0, 1 << 62)), harq_addr=int(rng.integers(0, 1 << 62)),
            cookie=int(rng.integers(0, 1 << 62)))
        raw = desc.pack()
        assert len(raw) == 64 and raw[20:24] == bytes(4) and raw[48:] == bytes(16)
        assert Descriptor.unpack(raw) == desc


def test_descriptor_fields_at_their_bytes():
    raw = Descriptor(tag=0x1234, bg2=1, lbrm=1, early_term=0, qm=6, nl=3, rv=2, pre_iter=1, max_iter=9,
                     ms_offset=5, llr_scale=40, tbs=0xABCDE8, g=0x01020304).pack()
    assert raw[0:2] == b"\x34\x12"
    assert raw[2] == 0x81 and raw[3] == 0x36 and raw[4] == 0x12
    assert raw[5] == 9 and raw[6] == 5 and raw[7] == 40
    assert raw[8:12] == b"\xe8\xcd\xab\x00" and raw[12:16] == b"\x04\x03\x02\x01"


def _legal():
    return Descriptor(tag=1, tbs=320, g=800, qm=2, nl=1, max_iter=4)


@pytest.mark.parametrize("change, error", [
    (dict(qm=3), "qm"), (dict(nl=0), "nl"), (dict(nl=5), "nl"), (dict(tbs=0), "tbs"),
    (dict(tbs=324), "tbs"), (dict(max_iter=0), "max_iter"), (dict(pre_iter=3), "pre_iter"),
    (dict(out_addr=32), "out_addr"), (dict(harq_en=1, harq_addr=8), "harq_addr"),
    (dict(g=0), "g"), (dict(g=801), "g"), (dict(lbrm=1), "tbs_lbrm"),
    (dict(bg2=1, tbs=8000, g=9600), "bprime"), (dict(tbs=1280456, g=3000000), "num_cb"),
    (dict(g=1 << 25), "e"),
])
def test_illegal_fields(change, error):
    assert derive(_legal()).legal
    assert error in derive(_legal().copy(**change)).errors


def test_zc_above_build_limit_and_compand():
    desc = Descriptor(tag=1, tbs=8000, g=9600, qm=2, max_iter=4)
    assert derive(desc).legal
    assert "zc" in derive(desc, z_max=96).errors
    assert "compand" in derive(desc.copy(compand=1), compand_build=False).errors


def test_k0_and_lbrm():
    desc = Descriptor(tag=1, tbs=1600, g=2400, qm=4, lbrm=1, tbs_lbrm=2400, rv=3, max_iter=4)
    p = derive(desc)
    assert (p.zc, p.N, p.Ncb) == (80, 5280, 3600)
    assert p.k0 == (56 * 3600 // 5280) * 80
    for rv, n in enumerate((0, 13, 25, 43)):
        q = derive(Descriptor(tag=1, bg2=1, tbs=4000, g=6000, qm=2, rv=rv, lbrm=1, tbs_lbrm=8000, max_iter=4))
        assert q.C == 2 and q.Ncb == 6000 and q.k0 == (n * 6000 // q.N) * q.zc


def test_e_split():
    p = derive(Descriptor(tag=1, tbs=8456, g=9002, qm=2, max_iter=4))
    assert p.C == 2 and p.E_list == [4500, 4502] and sum(p.E_list) == 9002
    p = derive(Descriptor(tag=1, bg2=1, tbs=26760, g=8 * 4800 + 24, qm=4, nl=2, max_iter=4))
    assert sum(p.E_list) == p.G and all(e % 8 == 0 for e in p.E_list)
