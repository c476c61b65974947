# Encoder model against py3gpp

from pathlib import Path

import numpy as np
import pytest
import yaml
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getBGNInfo
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode
from py3gpp.nrTBS import nrTBS

from ym_model import encoder, tables
from ym_model.case import generate
from ym_model.enc_reference import rate_match_sizes, reference_bits
from ym_model.encoder import EncDescriptor, derive_encode
from ym_model.harq import bursts
from ym_model.memory import ByteMemory

MODULATION = {1: "pi/2-BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def _tbs_draws(seed, count, max_c=None, zc_max=None, bg=None):
    """(A, bg) pairs from the TS 38.214 size formula, the graph chosen as TS 38.212 does."""
    rng = np.random.default_rng(seed)
    out = []
    while len(out) < count:
        qm = int(rng.choice([2, 4, 6, 8]))
        rate = float(rng.uniform(0.1, 0.93))
        A = int(nrTBS(MODULATION[qm], int(rng.integers(1, 5)), int(rng.integers(1, 274)),
                      int(rng.integers(12, 157)), rate))
        if A == 0:
            continue
        graph = getBGNInfo(A, rate)["BGN"]
        if bg is not None and graph != bg:
            continue
        geo = derive_encode(EncDescriptor(bg2=graph - 1, tbs=A, g=8, qm=8))
        if (max_c and geo.C > max_c) or (zc_max and geo.zc > zc_max):
            continue
        out.append((A, graph))
    return out


def _job(bg, A, qm, nl, rv, G=None, rate=None, lbrm=0, tbs_lbrm=0, rng=None):
    desc = EncDescriptor(tag=1, bg2=bg - 1, tbs=A, qm=qm, nl=nl, rv=rv, lbrm=lbrm, tbs_lbrm=tbs_lbrm,
                         g=qm * nl)
    p = derive_encode(desc)
    step = qm * nl
    if G is None:
        G = step * max(p.C, int(round(p.Kp * p.C / rate / step)))
    desc.g = G
    return desc, derive_encode(desc)


def _compare_chain(desc, p, rng):
    bits = rng.integers(0, 2, p.A).astype(np.uint8)
    _, _, words, ours = encoder.encode_tb(bits, p, desc.qm)
    ref = reference_bits(bits, p.bg, p.G, desc.qm, desc.nl, desc.rv, p.Ncb)
    assert len(ours) == p.G
    assert np.array_equal(ours, ref), f"BG{p.bg} A {p.A} G {p.G} qm {desc.qm} nl {desc.nl} rv {desc.rv}"
    return words


# Sizes and the byte alignment of the splitter
def test_formula_sizes_are_byte_aligned():
    blocks = set()
    for A, bg in _tbs_draws(1, 3000):
        p = derive_encode(EncDescriptor(bg2=bg - 1, tbs=A, g=8 * 1000, qm=8))
        assert "kprime_byte" not in p.errors, (A, bg)
        assert p.legal or p.errors == ["num_cb"], (A, bg, p.errors)
        if p.C > 1:
            assert (p.Kp - 24) % 8 == 0
        blocks.add(p.C)
    print(f"3000 sizes from the formula, C from {min(blocks)} to {max(blocks)}")
    assert min(blocks) == 1 and max(blocks) > 100


def test_dr30_size_is_illegal():
    p = derive_encode(EncDescriptor(bg2=0, tbs=8448, g=20000, qm=2))
    assert p.C == 2 and p.Bp % p.C == 0
    assert p.errors == ["kprime_byte"]

    # With B' a multiple of C, K' is a multiple of 8 exactly when B is one of 8 C
    for A in range(3832, 80000, 8):
        for bg in (1, 2):
            q = derive_encode(EncDescriptor(bg2=bg - 1, tbs=A, g=8 * 2000, qm=8))
            if q.C > 1 and q.Bp % q.C == 0:
                assert (q.Kp % 8 == 0) == (q.B % (8 * q.C) == 0), (A, bg)


@pytest.mark.parametrize("A", [8, 24, 3816, 3824, 3832, 3840, 8424, 20000])
def test_tb_crc_attachment(A):
    rng = np.random.default_rng(A)
    bits = rng.integers(0, 2, A)
    info = getBGNInfo(A, 0.5)
    ours = encoder.attach_tb_crc(bits)
    assert len(ours) == A + info["L"]
    assert np.array_equal(ours, nrCRCEncode(bits, info["CRC"])[:, 0])


@pytest.mark.parametrize("bg", [1, 2])
def test_segmentation_matches_py3gpp(bg):
    rng = np.random.default_rng(20 + bg)
    draws = _tbs_draws(30 + bg, 16, max_c=6, bg=bg)
    for A, _ in draws:
        p = derive_encode(EncDescriptor(bg2=bg - 1, tbs=A, g=8 * 100, qm=8))
        tb = encoder.attach_tb_crc(rng.integers(0, 2, A))
        ours = encoder.segment(tb, p)
        ref = nrCodeBlockSegmentLDPC(tb.astype(int), bg).T
        assert ours.shape == ref.shape
        filler = ref == -1
        assert np.all(filler[:, p.Kp:]) and not np.any(filler[:, :p.Kp])
        assert np.array_equal(ours[:, :p.Kp], ref[:, :p.Kp]) and not ours[:, p.Kp:].any()
    print(f"BG{bg}: {len(draws)} sizes segmented, C up to {max(derive_encode(EncDescriptor(bg2=bg - 1, tbs=a, g=800, qm=8)).C for a, _ in draws)}")


# LDPC encoding
@pytest.mark.parametrize("bg", [1, 2])
def test_every_lifting_size(bg):
    """Every Zc against py3gpp's nrLDPCEncode, or its row-by-row encoder on the right set.

    nrLDPCEncode picks the BG2 set from K = 10 Zc, which is wrong for Zc up to 64, and
    the row-by-row encoder turns the shift Zc - 105 of BG1 Zc 104 into -1 (no circulant).
    """
    rng = np.random.default_rng(40 + bg)
    for zc in tables.LIFT_SIZES:
        K = tables.INFO_COLS[bg] * zc
        info = rng.integers(0, 2, (2, K)).astype(np.uint8)
        info[:, K - int(rng.integers(0, zc + 1)):] = 0
        words = encoder.encode_blocks(info, bg, zc)
        if bg == 1 or zc > 64:
            ref = nrLDPCEncode(info.T.astype(int), bg).T.astype(np.uint8)
        else:
            bm = _load_basegraph(tables.set_index(zc), bg)
            ref = np.array([_encode_thangaraj(bm, zc, row.astype(int))[2 * zc:] for row in info], dtype=np.uint8)
        assert np.array_equal(words[:, 2 * zc:], ref), f"BG{bg} Zc {zc}"
        assert all(encoder.syndrome_ok(word, bg, zc) for word in words)


def _public_size(bg, ils):
    """A lifting size of the set for which py3gpp's nrLDPCEncode derives that set."""
    fits = [z for z in tables.LIFT_SETS[ils] if bg == 1 or z > 64]
    return fits[len(fits) // 2]


@pytest.mark.parametrize("bg", [1, 2])
@pytest.mark.parametrize("ils", range(8))
def test_public_encoder_every_set(bg, ils):
    zc = _public_size(bg, ils)
    rng = np.random.default_rng(ils * 7 + bg)
    K = tables.INFO_COLS[bg] * zc
    fillers = int(rng.integers(1, zc))
    cbs = rng.integers(0, 2, (K, 3))
    cbs[K - fillers:, :] = -1
    ref = nrLDPCEncode(cbs, bg)
    words = encoder.encode_blocks(np.where(cbs < 0, 0, cbs).T, bg, zc)[:, 2 * zc:].astype(np.int8)
    words[:, K - fillers - 2 * zc:K - 2 * zc] = -1
    assert np.array_equal(words, ref.T), f"BG{bg} set {ils} Zc {zc}"


# Whole chain
@pytest.mark.parametrize("bg", [1, 2])
@pytest.mark.parametrize("qm", [1, 2, 4, 6, 8])
def test_chain_every_rv_and_layers(bg, qm):
    rng = np.random.default_rng(100 + 10 * bg + qm)
    draws = _tbs_draws(200 + 10 * bg + qm, 8, max_c=4, zc_max=192, bg=bg)
    for k, (A, _) in enumerate(draws):
        rv = k % 4
        nl = 1 + (k // 2) % 4
        desc, p = _job(bg, A, qm, nl, rv, rate=float(rng.uniform(0.3, 0.9)))
        assert p.legal, p.errors
        _compare_chain(desc, p, rng)


@pytest.mark.parametrize("bg", [1, 2])
@pytest.mark.parametrize("rv", [0, 1, 2, 3])
def test_limited_buffer(bg, rv):
    rng = np.random.default_rng(300 + 4 * bg + rv)
    for A, _ in _tbs_draws(310 + 4 * bg + rv, 3, max_c=3, zc_max=192, bg=bg):
        qm = int(rng.choice([2, 4, 6, 8]))
        desc, p = _job(bg, A, qm, int(rng.integers(1, 3)), rv, rate=0.4)
        desc.lbrm = 1
        desc.tbs_lbrm = int(rng.integers((p.K - 2 * p.zc) * p.C * 2 // 3 + 1, p.N * p.C * 2 // 3))
        p = derive_encode(desc)
        assert p.legal and p.Ncb < p.N
        _compare_chain(desc, p, rng)

        # Beyond the limited buffer as well
        step = desc.qm * desc.nl
        desc.g = step * (p.C * (3 * p.Ncb) // (2 * step) + 1)
        p = derive_encode(desc)
        assert min(p.E_list) > p.Ncb
        _compare_chain(desc, p, rng)


@pytest.mark.parametrize("bg", [1, 2])
def test_repetition_beyond_ncb(bg):
    rng = np.random.default_rng(400 + bg)
    for A in (24, 200, 1000) if bg == 2 else (320, 1600, 4000):
        for rv in range(4):
            qm = (1, 2, 4, 8)[rv]
            desc, p = _job(bg, A, qm, 1, rv, G=0)
            buffer_len = p.Ncb - p.fillers_below_ncb
            desc.g = qm * -(-(buffer_len * (2 + rv) + 3) // qm)
            p = derive_encode(desc)
            assert p.E(0) > buffer_len
            _compare_chain(desc, p, rng)

        # E an exact multiple of the transmitted part of the buffer
        desc, p = _job(bg, A, 1, 1, 0, G=0)
        desc.g = 3 * (p.Ncb - p.fillers_below_ncb)
        _compare_chain(desc, derive_encode(desc), rng)


@pytest.mark.parametrize("bg", [1, 2])
def test_many_blocks(bg):
    rng = np.random.default_rng(500 + bg)
    draws = [a for a, _ in _tbs_draws(510 + bg, 400, max_c=20, bg=bg)]
    counts = {a: derive_encode(EncDescriptor(bg2=bg - 1, tbs=a, g=8, qm=8)).C for a in draws}
    picked = [max(counts, key=counts.get)] + [a for a in draws if 2 <= counts[a] <= 8][:2]
    for A in picked:
        qm = int(rng.choice([2, 4, 6, 8]))
        desc, p = _job(bg, A, qm, int(rng.integers(1, 5)), int(rng.integers(0, 4)), rate=float(rng.uniform(0.2, 0.9)))
        assert p.legal, p.errors
        _compare_chain(desc, p, rng)
    print(f"BG{bg}: C {[counts[a] for a in picked]}")
    assert counts[picked[0]] >= 16


def test_sizes_split_as_specified():
    assert rate_match_sizes(1000, 3, 2, 1) == [332, 334, 334]
    p = derive_encode(EncDescriptor(tbs=25104, g=1000 * 6 * 2 + 6 * 2 * 2, qm=6, nl=2))
    assert p.E_list == rate_match_sizes(p.G, p.C, 6, 2)


# Output run, descriptor and completion
def test_run_image():
    bits = np.zeros(1001, dtype=np.uint8)
    bits[[0, 9, 1000]] = 1
    data = encoder.run_bytes(bits)
    assert len(data) == 126
    assert data[0] == 0x80 and data[1] == 0x40 and data[125] == 0x80
    assert encoder.run_beats(1001) == 2 and encoder.last_beat_bytes(1001) == 126 - 64
    assert encoder.last_beat_bytes(1024) == 64 and encoder.last_beat_bytes(521) == 2
    assert np.array_equal(encoder.payload_bits(np.array([0xA5, 0x3C]), 12), [1, 0, 1, 0, 0, 1, 0, 1, 0, 0, 1, 1])


def test_descriptor_layout():
    desc = EncDescriptor(tag=0xBEEF, bg2=1, lbrm=1, qm=6, nl=3, rv=2, tbs=0xABCDE8, g=0x12345678,
                         tbs_lbrm=0x9ABCDEF0, out_addr=0x1122334455667740, tb_addr=0x0102030405060780,
                         cookie=0xFEDCBA9876543210)
    raw = bytearray(desc.pack())
    assert raw[2] == 0x81 and raw[3] == 0x36 and raw[4] == 2
    assert raw[8:12] == bytes([0xE8, 0xCD, 0xAB, 0]) and raw[32] == 0x80

    # Reserved bits and the decode-only fields are ignored
    rng = np.random.default_rng(5)
    noise = bytearray(rng.integers(0, 256, 64, dtype=np.uint8).tobytes())
    for offset in range(64):
        keep = {2: 0x81, 3: 0x7F, 4: 0x03}.get(offset, 0 if offset in (5, 6, 7, 11) or offset >= 48 or
                                                  20 <= offset < 24 else 0xFF)
        raw[offset] = (raw[offset] & keep) | (noise[offset] & ~keep & 0xFF)
    assert EncDescriptor.unpack(bytes(raw)) == desc


ILLEGAL = [
    ({"qm": 3}, "qm"), ({"qm": 0}, "qm"), ({"nl": 0}, "nl"), ({"nl": 5}, "nl"),
    ({"tbs": 0}, "tbs"), ({"tbs": 1004}, "tbs"), ({"g": 0}, "g"), ({"g": 1001}, "g"),
    ({"g": 2, "tbs": 25104}, "g_below_c"), ({"g": 2**25}, "e"), ({"out_addr": 0x10020}, "out_addr"),
    ({"tb_addr": 0x20008}, "tb_addr"), ({"lbrm": 1, "tbs_lbrm": 0}, "tbs_lbrm"),
    ({"tbs": 8448}, "kprime_byte"), ({"tbs": 1_300_000}, "num_cb"), ({"bg2": 1, "tbs": 600_000}, "num_cb"),
]


@pytest.mark.parametrize("change,error", ILLEGAL, ids=[e for _, e in ILLEGAL])
def test_illegal_fields(change, error):
    desc = EncDescriptor(tag=7, tbs=1000, g=2400, qm=2, out_addr=0x10000, tb_addr=0x20000, cookie=5)
    assert derive_encode(desc).legal
    desc = desc.copy(**change)
    p = derive_encode(desc)
    assert error in p.errors, p.errors
    out = encoder.Encoder().run(desc, ByteMemory(), 0x30000)
    assert out.desc_err and out.blocks == 0 and not out.payload_bursts and not out.out_bursts
    expect = bytearray(64)
    expect[0:2] = (7).to_bytes(2, "little")
    expect[2] = 1
    expect[8] = 5
    assert out.completion == bytes(expect)


def test_encoder_run_and_errors():
    host = ByteMemory()
    rng = np.random.default_rng(6)
    payload = rng.integers(0, 256, 3200, dtype=np.uint8)
    host.write(0x40000, payload)
    desc = EncDescriptor(tag=3, tbs=25104, g=3 * 6000, qm=2, out_addr=0x100000, tb_addr=0x40000, cookie=9)
    p = derive_encode(desc)
    clean = encoder.Encoder().run(desc, host, 0x80000)
    assert clean.flags == 0 and clean.blocks == p.C == 3
    assert clean.completion[4:6] == bytes([3, 0]) and not any(clean.completion[16:])
    assert [b for _, b, _ in clean.payload_bursts] == [16, 16, 16, 2]
    assert len(clean.out_bytes) == 18000 // 8

    # Payload burst 2 answered with an error counts as zero
    model = encoder.Encoder()
    model.payload_bus.read_errors.add(2)
    model.out_bus.write_errors.add(1)
    model.cmpl_bus.write_errors.add(1)
    failed = model.run(desc, host, 0x80000)
    assert failed.read_err and failed.out_err and failed.cmpl_write_err
    assert failed.completion[2] == 0b1010
    zeroed = payload[:25104 // 8].copy()
    zeroed[1024:2048] = 0
    assert np.array_equal(failed.payload, zeroed)
    _, _, _, expect = encoder.encode_tb(encoder.payload_bits(zeroed, 25104), p, 2)
    assert np.array_equal(failed.bits, expect)

    # Counters
    regs = encoder.EncRegisters(desc_size=4, cmpl_size=2)
    for outcome in (clean, failed, encoder.Encoder().run(desc.copy(qm=3), host, 0)):
        regs.fetch()
        regs.blocks_encoded(outcome.blocks)
        regs.complete(outcome)
    assert (regs.desc_cons, regs.cmpl_prod) == (3, 1)
    assert (regs.err_desc, regs.err_read, regs.err_write, regs.perf_blocks) == (1, 1, 2, 6)
    assert regs.cmpl_write_err and regs.irq_cmpl_write_err
    regs.soft_reset()
    assert (regs.desc_cons, regs.cmpl_prod, regs.cmpl_write_err, regs.irq_cmpl_write_err) == (0, 0, False, True)


# Case files
CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"


def _beats(path, with_mask=True):
    beats = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        data = bytes.fromhex(fields[-1])[::-1]
        beats[int(fields[0], 16)] = (int(fields[1], 16) if with_mask else (1 << 64) - 1, data)
    return beats


def _read(beats, addr, length):
    out = bytearray()
    while len(out) < length:
        base = (addr + len(out)) & ~63
        start = addr + len(out) - base
        data = beats.get(base, (0, bytes(64)))[1]
        out += data[start:start + min(64 - start, length - len(out))]
    return bytes(out)


@pytest.mark.parametrize("name", ["enc_g_odd", "enc_out_write_err", "enc_payload_read_err", "enc_srst_read"])
def test_case_files_replay_with_py3gpp(name, tmp_path):
    """Every expected run, rebuilt from the written files with py3gpp alone."""
    generate(yaml.safe_load((CASES / f"{name}.yaml").read_text()), name, tmp_path, report=lambda line: None)
    config = dict(line.split(" ", 1) for line in (tmp_path / "config.txt").read_text().splitlines())
    init = _beats(tmp_path / "host_init.hex", with_mask=False)
    expect = _beats(tmp_path / "expect_host.hex")
    errors = {}
    for line in (tmp_path / "config.txt").read_text().splitlines():
        if line.startswith("inject "):
            _, kind, index = line.split()
            errors.setdefault(kind, set()).add(int(index))
    reads = writes = 0
    for line in (tmp_path / "expect_enc_jobs.txt").read_text().splitlines():
        _, k, entry, tag, tb_addr, A, out_addr, G, beats, last, state = line.split()
        tb_addr, A, out_addr, G, beats, last = (int(v, 16) for v in (tb_addr, A, out_addr, G, beats, last))
        if state != "1":
            continue

        # Payload as the reads return it, a failed burst counting as zero
        payload = bytearray(_read(init, tb_addr, A // 8))
        for start, count in bursts(tb_addr, -(-A // 512)):
            reads += 1
            if reads in errors.get("payload_rresp_err", ()):
                offset = start - tb_addr
                payload[offset:offset + 64 * count] = bytes(len(payload[offset:offset + 64 * count]))
        desc = EncDescriptor.unpack(_read(init, int(config["enc_desc_base"], 0) + 64 * int(entry, 16), 64))
        assert desc.tag == int(tag, 16)
        p = derive_encode(desc)
        ref = reference_bits(np.unpackbits(np.frombuffer(bytes(payload), dtype=np.uint8))[:A], p.bg, G,
                             desc.qm, desc.nl, desc.rv, p.Ncb)
        image = bytearray(np.packbits(ref).tobytes()) + bytes([0x5A]) * (64 * beats - -(-G // 8))
        for start, count in bursts(out_addr, beats):
            writes += 1
            if writes in errors.get("enc_out_bresp_err", ()):
                offset = start - out_addr
                image[offset:offset + 64 * count] = bytes([0x5A]) * (64 * count)
        assert last == (-(-(G % 512) // 8) or 64)
        for offset in range(0, 64 * beats, 64):
            mask, data = expect[out_addr + offset]
            assert mask == (1 << 64) - 1
            assert data == bytes(image[offset:offset + 64]), f"job {k} beat {offset // 64}"


def test_generator_checks_every_job_against_py3gpp(tmp_path, monkeypatch):
    case = yaml.safe_load((CASES / "enc_smoke.yaml").read_text())
    lines = []
    generate(case, "enc_smoke", tmp_path / "good", report=lines.append)
    assert sum("checked against py3gpp" in line for line in lines) == len(case["enc_jobs"])

    # One wrong bit stops the generator before it writes a file
    real = encoder.encode_tb

    def flipped(*args):
        stages = real(*args)
        stages[3][-1] ^= 1
        return stages

    monkeypatch.setattr(encoder, "encode_tb", flipped)
    with pytest.raises(AssertionError, match="differ from py3gpp"):
        generate(case, "enc_smoke", tmp_path / "bad", report=lambda line: None)
    assert not (tmp_path / "bad").exists()
