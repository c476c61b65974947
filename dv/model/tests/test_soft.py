# Soft-output export: order against py3gpp, values from the decoder's final state

import numpy as np
import pytest

from ym_model import soft, tables
from ym_model.budget import block_counts
from ym_model.decoder import DecoderState
from ym_model.derive import derive
from ym_model.descriptor import Descriptor
from ym_model.harq import BusCounter
from ym_model.memory import ByteMemory
from ym_model.ratematch import deinterleave, positions
from ym_model.system import FLAG_SOFT_ERR, Subsystem
from ym_model.transmit import encode_tb, rate_match_tb


def _order_job(bg, A, G, qm, nl=1, rv=0, lbrm=False, tbs_lbrm=0):
    desc = Descriptor(tag=1, bg2=bg - 1, tbs=A, g=G, qm=qm, nl=nl, rv=rv, lbrm=int(lbrm),
                      tbs_lbrm=tbs_lbrm, max_iter=4, soft_en=1)
    p = derive(desc)
    assert p.legal, p.errors
    return desc, p


# Both graphs, every Qm, repetition above Ncb, limited buffer with rv3, fillers with unequal E
ORDER_JOBS = [
    dict(bg=1, A=8456, G=10002, qm=2),                  # two blocks, fillers, e_lo != e_hi
    dict(bg=1, A=1600, G=2400, qm=1, rv=2),
    dict(bg=1, A=2000, G=3600, qm=4, rv=1, nl=3),
    dict(bg=1, A=480, G=6000, qm=6, rv=3),               # E far above Ncb
    dict(bg=1, A=19992, G=31200, qm=8, rv=0),
    dict(bg=1, A=1600, G=2400, qm=4, rv=3, lbrm=True, tbs_lbrm=2400),
    dict(bg=1, A=12000, G=14400, qm=6, rv=3, lbrm=True, tbs_lbrm=16000, nl=2),
    dict(bg=2, A=400, G=720, qm=2, rv=0),
    dict(bg=2, A=64, G=300, qm=6, rv=2),                 # Kb 6, whole filler columns
    dict(bg=2, A=2000, G=2400, qm=1, rv=3),
    dict(bg=2, A=3000, G=4000, qm=4, rv=1, nl=2),
    dict(bg=2, A=800, G=12000, qm=8, rv=2),              # E far above Ncb
    dict(bg=2, A=4000, G=3000, qm=4, rv=3, lbrm=True, tbs_lbrm=8000),
    dict(bg=2, A=9000, G=9600, qm=2, rv=3, lbrm=True, tbs_lbrm=9000),
]


def _job_id(job):
    name = f"bg{job['bg']}_A{job['A']}_qm{job['qm']}_rv{job.get('rv', 0)}"
    return name + ("_lbrm" if job.get("lbrm") else "")


@pytest.mark.parametrize("job", ORDER_JOBS, ids=_job_id)
def test_export_order_matches_py3gpp(job):
    desc, p = _order_job(**job)
    rng = np.random.default_rng(job["A"] + job["G"])
    images = []
    for r in range(p.C):
        # Draw values around -1, so that a filler test on values would shift the stream
        every_row = range(4, tables.ROWS[p.bg])
        columns = [(col, rng.integers(-3, 3, p.zc)) for col in soft.drained_column_numbers(p.bg, every_row)]
        images.append(soft.soft_image(p, columns))
    stream = soft.check_order(p, desc, images)
    assert np.count_nonzero(stream == -1) > 0
    print(f"bg{p.bg} C {p.C} Zc {p.zc} Ncb {p.Ncb} k0 {p.k0} E {p.e_lo}/{p.e_hi} F {p.F}: "
          f"{p.G} bytes in py3gpp's order")


def test_order_check_catches_a_wrong_order(monkeypatch):
    desc, p = _order_job(bg=1, A=8456, G=10002, qm=2)
    rng = np.random.default_rng(2)
    images = [soft.soft_image(p, [(c, rng.integers(-127, 128, p.zc)) for c in range(2, 68)]) for _ in range(2)]
    soft.check_order(p, desc, images)
    monkeypatch.setattr(soft, "interleave", lambda values, qm: np.asarray(values))
    with pytest.raises(AssertionError):
        soft.check_order(p, desc, images)


def test_soft_values_given_to_py3gpp_lose_bytes():
    # py3gpp drops a soft value of -1 as a filler, which is why only indices are given to it
    from py3gpp.nrRateMatchLDPC import _rateMatch

    desc, p = _order_job(bg=2, A=400, G=720, qm=2)
    values = np.random.default_rng(3).integers(-3, 3, p.Ncb)
    values[p.filler_lo:p.filler_hi] = -1
    gather = soft.py3gpp_gather(p, desc)
    direct = _rateMatch(values, p.E(0), p.k0, p.Ncb, desc.qm)
    assert len(direct) == p.E(0) and not np.array_equal(direct, values[gather])


def test_order_cases_cover_the_corners():
    seen = {"qm": set(), "bg": set(), "repeat": False, "lbrm_rv3": False, "fillers_unequal_e": False}
    for job in ORDER_JOBS:
        desc, p = _order_job(**job)
        seen["qm"].add(desc.qm)
        seen["bg"].add(p.bg)
        seen["repeat"] |= p.e_hi > p.Ncb - p.fillers_below_ncb
        seen["lbrm_rv3"] |= bool(desc.lbrm) and desc.rv == 3 and p.Ncb < p.N
        seen["fillers_unequal_e"] |= p.C > 1 and p.F > 0 and p.e_lo != p.e_hi
    assert seen["qm"] == {1, 2, 4, 6, 8} and seen["bg"] == {1, 2}
    assert seen["repeat"] and seen["lbrm_rv3"] and seen["fillers_unequal_e"]


# End-to-end jobs through the subsystem model

def _llrs(desc, p, snr_db=None, amp=40, seed=1):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, desc.tbs)
    _, coded = encode_tb(bits, p.bg)
    tx = rate_match_tb(coded, p, desc).astype(np.float64)
    symbols = 1.0 - 2.0 * tx
    if snr_db is None:
        return (symbols * amp).astype(np.int64), coded
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (snr_db / 10.0)))
    llr = 2.0 * (symbols + rng.normal(0.0, sigma, len(symbols))) / sigma**2
    return np.clip(np.round(4 * llr), -128, 127).astype(np.int64), coded


def _run(desc, snr_db=None, amp=40, seed=1, cmpl_addr=None, model=None):
    p = derive(desc)
    llrs, coded = _llrs(desc, p, snr_db, amp, seed)
    model = model or Subsystem()
    job = model.run(desc, np.concatenate([llrs, np.zeros(-len(llrs) % 64, dtype=np.int64)]), cmpl_addr)
    return job, p, coded


def _images(p, job, mode, counts=None):
    counts = counts or [None] * p.C
    return [soft.soft_image(p, b.soft.columns(mode, c)) for b, c in zip(job.blocks, counts)]


def _ch_images(p, job):
    return [soft.soft_image(p, [(c, b.soft.ch[c]) for c in soft.drained_column_numbers(p.bg, b.active_ext)])
            for b in job.blocks]


E2E_JOBS = [
    dict(bg=1, A=8456, G=10002, qm=2, snr_db=3.0, max_iter=6),
    dict(bg=2, A=400, G=720, qm=2, snr_db=1.5, max_iter=8),
    dict(bg=1, A=480, G=6000, qm=6, rv=3, snr_db=-3.0, max_iter=5),
    dict(bg=1, A=1600, G=2400, qm=4, rv=3, lbrm=1, tbs_lbrm=2400, snr_db=4.0, max_iter=6),
    dict(bg=2, A=64, G=300, qm=6, rv=2, snr_db=2.0, max_iter=6, nl=1),
    dict(bg=2, A=3000, G=4000, qm=4, rv=1, nl=2, snr_db=5.0, max_iter=6, offset_ms=1, ms_offset=2),
]


@pytest.mark.parametrize("mode", [soft.SOFT_APP, soft.SOFT_EXTRINSIC])
@pytest.mark.parametrize("job", E2E_JOBS, ids=_job_id)
def test_job_stream_matches_py3gpp_order(job, mode):
    job = dict(job)
    snr = job.pop("snr_db")
    desc = Descriptor(tag=1, bg2=job.pop("bg") - 1, tbs=job.pop("A"), g=job.pop("G"), soft_en=1,
                      soft_mode=mode, **job)
    outcome, p, _ = _run(desc, snr, seed=desc.tbs)
    stream = np.frombuffer(outcome.soft_bytes, dtype=np.int8).astype(np.int64)
    assert len(stream) == p.G
    assert np.array_equal(stream, soft.check_order(p, desc, _images(p, outcome, mode)))
    assert np.all(np.abs(stream) <= 127)
    print(f"bg{p.bg} C {p.C} mode {mode}: blocks crc/iters "
          f"{[(int(b.crc_ok), b.iters) for b in outcome.blocks]}")


def test_repetitions_carry_one_value():
    desc = Descriptor(tag=1, tbs=480, g=6000, qm=6, rv=3, max_iter=3, soft_en=1, soft_mode=1)
    outcome, p, _ = _run(desc, snr_db=-2.0)
    stream = np.frombuffer(outcome.soft_bytes, dtype=np.int8)
    e_order = deinterleave(stream, desc.qm)
    pos = positions(p, p.G)
    length = p.Ncb - p.fillers_below_ncb
    assert p.G > 2 * length
    for e in range(length, p.G):
        assert e_order[e] == e_order[e - length]
    assert not np.any((pos >= p.filler_lo) & (pos < p.filler_hi))


# Values from the final state

def test_extension_lanes_follow_the_row_rotation():
    # Every extension circulant of both graphs is the identity, so lane l is position l
    for bg in (1, 2):
        for zc in tables.LIFT_SIZES:
            table = tables.shifts(bg, zc)
            assert all(table[r, tables.ext_column(bg, r)] == 0 for r in range(4, tables.ROWS[bg]))
    bg, zc, row = 1, 13, 7
    col = tables.ext_column(bg, row)
    shift = int(tables.shifts(bg, zc)[row, col])
    ch = np.zeros((tables.COLS[bg], zc), dtype=np.int64)
    ch[col] = np.arange(zc) - 6
    state = DecoderState(np.zeros((tables.KERNEL_COLS[bg], zc), dtype=np.int8),
                         np.zeros((tables.ROWS[bg], zc), dtype=np.int8))
    state.c2v_ext[row] = np.arange(zc) + 1
    out = dict(soft.column_values(bg, zc, ch, state, [row], soft.SOFT_EXTRINSIC))
    app = dict(soft.column_values(bg, zc, ch, state, [row], soft.SOFT_APP))
    for lane in range(zc):
        assert out[col][(lane + shift) % zc] == lane + 1
        assert app[col][(lane + shift) % zc] == lane + 1 + ch[col][(lane + shift) % zc]
    assert list(out)[:2] == [2, 3] and list(out)[-1] == col


def test_error_free_values_carry_the_code_bits():
    # Every message agrees with the codeword, so every exported value has the sign of its bit
    for bg, A, G in ((1, 1600, 3000), (2, 400, 1800)):
        for mode in (soft.SOFT_APP, soft.SOFT_EXTRINSIC):
            desc = Descriptor(tag=1, bg2=bg - 1, tbs=A, g=G, qm=2, early_term=0, max_iter=2,
                              soft_en=1, soft_mode=mode)
            outcome, p, coded = _run(desc, amp=40)
            image, valid = _images(p, outcome, mode)[0]
            sent = np.zeros(p.Ncb, dtype=bool)
            sent[positions(p, p.E(0))] = True
            bit = coded[:p.Ncb, 0]
            check = sent & valid
            assert np.all(image[check] != 0)
            assert np.array_equal(image[check] < 0, bit[check] == 1)


def test_pass_in_pre_iteration_exports_zero_c2v():
    desc = Descriptor(tag=1, tbs=1600, g=4000, qm=2, pre_iter=2, max_iter=6, soft_en=1)
    for mode in (soft.SOFT_APP, soft.SOFT_EXTRINSIC):
        outcome, p, _ = _run(desc.copy(soft_mode=mode), amp=40)
        block = outcome.blocks[0]
        assert block.kernel_final and block.full_iters == 0 and block.iters == 1 and block.crc_ok
        assert block.active_ext
        ext = {tables.ext_column(p.bg, r) for r in block.active_ext}
        for col, values in block.soft.columns(mode):
            if col in ext:
                expect = block.soft.ch[col] if mode == soft.SOFT_APP else np.zeros(p.zc)
                assert np.array_equal(values, expect)


def test_export_state_is_that_of_the_last_iteration():
    # The state at count n equals the final state of a decode limited to n iterations
    base = Descriptor(tag=1, tbs=1600, g=3000, qm=2, pre_iter=2, max_iter=8, soft_en=1, budget_en=1,
                      min_iter=1)
    ends = set()
    for snr, early in ((0.5, 1), (1.5, 1), (-2.0, 1), (1.0, 0)):
        desc = base.copy(early_term=early)
        outcome, p, _ = _run(desc, snr_db=snr, seed=3)
        block = outcome.blocks[0]
        counts = [c.count for c in block_counts(block, desc.min_iter)]
        assert counts[-1] == block.iters
        ends.add("max_iter" if block.full_iters == desc.max_iter else "passed")
        ends.add("early_term_off" if not early else "early_term_on")
        for count in counts:
            full = count - block.pre_run
            single, _, _ = _run(desc.copy(budget_en=0, min_iter=0, max_iter=full), snr_db=snr, seed=3)
            for mode in (soft.SOFT_APP, soft.SOFT_EXTRINSIC):
                assert single.blocks[0].iters == count
                limited = single.blocks[0].soft.columns(mode)
                stopped = block.soft.columns(mode, count)
                assert all(np.array_equal(a[1], b[1]) for a, b in zip(limited, stopped))
        print(f"snr {snr} early_term {early}: counts {counts}, pre-iterations {block.pre_run}")
    assert ends == {"max_iter", "passed", "early_term_off", "early_term_on"}


def test_decoded_bits_and_app_signs_agree():
    # A passing block in APP mode: every sent information position has the sign of its bit
    checked = 0
    for seed, (bg, A, G, snr) in enumerate([(1, 8456, 10002, 3.0), (2, 400, 720, 2.0), (1, 1600, 2400, 2.5),
                                            (2, 3000, 4000, 4.0), (1, 480, 6000, -3.0)]):
        desc = Descriptor(tag=1, bg2=bg - 1, tbs=A, g=G, qm=2, max_iter=8, soft_en=1)
        outcome, p, _ = _run(desc, snr_db=snr, seed=seed + 20)
        stream = np.frombuffer(outcome.soft_bytes, dtype=np.int8).astype(np.int64)
        offset = 0
        for r, block in enumerate(outcome.blocks):
            E = p.E(r)
            values = deinterleave(stream[offset:offset + E], desc.qm)
            offset += E
            if not block.crc_ok:
                continue
            pos = positions(p, E)
            info = pos < p.filler_lo
            bit = block.bits[pos[info] + 2 * p.zc]
            assert np.array_equal(values[info] < 0, bit == 1)
            checked += int(info.sum())
    assert checked > 10000


def test_extrinsic_plus_ch_is_app():
    for seed, (bg, A, G, snr) in enumerate([(1, 8456, 10000, 1.0), (2, 400, 720, 0.0), (1, 480, 6000, -4.0)]):
        desc = Descriptor(tag=1, bg2=bg - 1, tbs=A, g=G, qm=4, max_iter=5, soft_en=1)
        assert derive(desc).legal
        app, p, _ = _run(desc.copy(soft_mode=0), snr_db=snr, seed=seed)
        ext, _, _ = _run(desc.copy(soft_mode=1), snr_db=snr, seed=seed)
        a = np.frombuffer(app.soft_bytes, dtype=np.int8).astype(np.int64)
        x = np.frombuffer(ext.soft_bytes, dtype=np.int8).astype(np.int64)
        ch = np.concatenate([soft.block_stream(p, image, valid, p.E(r), desc.qm)
                             for r, (image, valid) in enumerate(_ch_images(p, app))])
        free = (np.abs(a) < 127) & (np.abs(x) < 127)
        assert np.array_equal(x[free] + ch[free], a[free])
        assert free.mean() > 0.5


def test_budget_counts_give_their_own_streams():
    desc = Descriptor(tag=1, tbs=1600, g=3000, qm=2, early_term=0, max_iter=5, soft_en=1, budget_en=1,
                      min_iter=1)
    outcome, p, _ = _run(desc, snr_db=0.5, seed=4)
    block = outcome.blocks[0]
    streams = [soft.block_soft_bytes(p, block.soft, p.E(0), desc.qm, desc.soft_mode, c) for c in range(1, 6)]
    assert np.array_equal(streams[-1], np.frombuffer(outcome.soft_bytes, dtype=np.int8))
    assert any(not np.array_equal(streams[0], s) for s in streams[1:])
    with pytest.raises(ValueError):
        block.soft.columns(0, 6)


# Descriptor, completion and registers

def test_descriptor_soft_fields():
    desc = Descriptor(tag=7, tbs=1600, g=2400, soft_en=1, soft_mode=1, soft_addr=0x1234_5678_9ABC_DE40)
    raw = desc.pack()
    assert raw[52] == 0x03 and raw[53:56] == b"\0\0\0"
    assert int.from_bytes(raw[56:64], "little") == 0x1234_5678_9ABC_DE40
    back = Descriptor.unpack(raw)
    assert (back.soft_en, back.soft_mode, back.soft_addr) == (1, 1, 0x1234_5678_9ABC_DE40)
    other = bytearray(raw)
    other[52] = 0xFD
    back = Descriptor.unpack(bytes(other))
    assert (back.soft_en, back.soft_mode) == (1, 0)
    assert derive(desc).legal
    assert "soft_addr" in derive(desc.copy(soft_addr=0x1000_0020)).errors
    assert derive(desc.copy(soft_en=0, soft_addr=0x1000_0021)).legal


def test_soft_mode_and_addr_ignored_without_soft_en():
    desc = Descriptor(tag=1, tbs=1600, g=2400, qm=2, soft_en=0, soft_mode=1, soft_addr=0x31)
    outcome, _, _ = _run(desc, snr_db=3.0, cmpl_addr=0x4000)
    plain, _, _ = _run(desc.copy(soft_mode=0, soft_addr=0), snr_db=3.0, cmpl_addr=0x4000)
    assert outcome.soft_bytes == b"" and not outcome.soft_bursts
    assert outcome.completion == plain.completion


def test_unaligned_soft_addr_is_a_descriptor_error():
    desc = Descriptor(tag=1, tbs=1600, g=2400, qm=2, soft_en=1, soft_addr=0x8010)
    outcome, _, _ = _run(desc, snr_db=3.0, cmpl_addr=0x4000)
    assert outcome.desc_err and not outcome.soft_export
    assert outcome.soft_bytes == b"" and not outcome.soft_bursts and not outcome.out_bursts
    assert outcome.completion[2] == 1


def test_soft_write_error_sets_soft_err():
    desc = Descriptor(tag=1, tbs=8456, g=10002, qm=2, soft_en=1, soft_addr=0x20_0000)
    model = Subsystem()
    model.soft_bus = BusCounter("soft")
    model.soft_bus.write_errors.add(3)
    outcome, _, _ = _run(desc, snr_db=4.0, cmpl_addr=0x4000, model=model)
    assert [b for _, b, _ in outcome.soft_bursts] == [16] * 9 + [13]
    assert [e for *_, e in outcome.soft_bursts] == [False, False, True] + [False] * 7
    assert outcome.soft_err and outcome.completion[2] >> FLAG_SOFT_ERR & 1
    assert not outcome.out_err
    clean, _, _ = _run(desc, snr_db=4.0, cmpl_addr=0x4000)
    assert not clean.completion[2] >> FLAG_SOFT_ERR & 1
    assert clean.soft_bytes == outcome.soft_bytes


def test_soft_bytes_land_like_the_output():
    desc = Descriptor(tag=1, tbs=8456, g=10002, qm=2, soft_en=1, soft_addr=0x20_0000)
    outcome, p, _ = _run(desc, snr_db=4.0)
    mem = ByteMemory()
    mem.write(desc.soft_addr, np.frombuffer(outcome.soft_bytes, dtype=np.uint8))
    first = np.frombuffer(outcome.soft_bytes, dtype=np.int8)[:p.E(0)]
    assert np.array_equal(first, soft.block_soft_bytes(p, outcome.blocks[0].soft, p.E(0), 2, 0))
    assert soft.block_byte_offset(p, 1) == p.E(0)


# Vectors written by the case generator

SOFT_CASE = {
    "config": {"seed": 5, "serial": 1},
    "jobs": [
        {"bg": 1, "A": 8456, "G": 10002, "qm": 2, "snr_db": 4.0, "soft_en": 1},
        {"bg": 2, "A": 400, "E": 720, "qm": 4, "snr_db": 2.0, "soft_en": 1, "soft_mode": 1,
         "inject": {"soft_bresp_err": 1}},
        {"bg": 1, "A": 1600, "G": 2400, "soft_en": 1, "soft_offset": 16, "snr_db": 4.0},
        {"bg": 1, "A": 1600, "G": 2400, "soft_mode": 1, "soft_addr": 0x33, "snr_db": 4.0},
        {"bg": 1, "A": 1600, "G": 3000, "soft_en": 1, "budget_en": 1, "min_iter": 1, "max_iter": 5,
         "early_term": 0, "snr_db": 0.5, "deadline": "far"},
    ],
}


def _beats(path):
    out = {}
    for line in path.read_text().splitlines():
        addr, mask, data = line.split()
        out[int(addr, 16)] = (int(mask, 16), bytes.fromhex(data)[::-1])
    return out


def _expected_bytes(beats, addr, length):
    data, mask = bytearray(length), [False] * length
    for n in range(length):
        base = (addr + n) & ~63
        if base in beats and beats[base][0] >> ((addr + n) & 63) & 1:
            data[n] = beats[base][1][(addr + n) & 63]
            mask[n] = True
    return bytes(data), mask


def test_generated_soft_vectors(tmp_path):
    from ym_model.case import generate

    builder = generate(SOFT_CASE, "soft_vectors", tmp_path, report=lambda line: None)
    host = _beats(tmp_path / "expect_host.hex")
    lines = [line.split() for line in (tmp_path / "expect_jobs.txt").read_text().splitlines()]
    soft_lines = {int(f[1], 16): f for f in lines if f[0] == "soft"}
    assert sorted(soft_lines) == [0, 1, 2, 4]
    config = (tmp_path / "config.txt").read_text().splitlines()
    assert "inject_job soft_bresp_err 1 1" in config

    jobs = builder.main
    for k, job in enumerate(jobs):
        outcome = builder.outcomes[job.index]
        d, p = job.desc, job.params
        raw = Descriptor.unpack(d.pack())
        assert (raw.soft_en, raw.soft_mode, raw.soft_addr) == (d.soft_en, d.soft_mode, d.soft_addr)
        if k not in soft_lines:
            assert not outcome.soft_bytes
            continue
        _, _, addr, g, mode, beats, last, legal = soft_lines[k]
        assert (int(addr, 16), int(g, 16), int(mode, 16), int(beats, 16)) == (d.soft_addr, d.g, d.soft_mode,
                                                                               -(-d.g // 64))
        if not int(legal, 16):
            assert outcome.desc_err and d.soft_addr % 64 and int(last, 16) == 0
            assert not _expected_bytes(host, d.soft_addr, d.g)[1][0]
            continue
        assert int(last, 16) == p.E(p.C - 1)

        # A fresh model gives the same stream from the descriptor as written
        fresh = Subsystem().run(Descriptor.unpack(d.pack()), job.packets[-1].llrs)
        assert fresh.soft_bytes == outcome.soft_bytes
        length = -(-d.g // 64) * 64
        data, mask = _expected_bytes(host, d.soft_addr, length)
        if d.budget_en:
            assert not any(mask)
            continue
        stream = bytearray(outcome.soft_bytes) + bytes(length - d.g)
        for addr, count, err in outcome.soft_bursts:
            if err:
                stream[addr - d.soft_addr:addr - d.soft_addr + 64 * count] = bytes(64 * count)
        assert all(mask) and data == bytes(stream)
        cmpl = _expected_bytes(host, builder._cmpl_addr(job), 4)[0]
        assert cmpl[2] >> FLAG_SOFT_ERR & 1 == int(outcome.soft_err) == int(k == 1)

    # The budget job's lines at its natural count give the model's stream, the zero tail included
    job = jobs[4]
    outcome = builder.outcomes[job.index]
    block = outcome.blocks[0]
    image = ByteMemory()
    for f in lines:
        if f[0] == "softbits" and int(f[1], 16) == 4 and int(f[3], 16) == block.iters:
            beat = bytes.fromhex(f[6])[::-1]
            mask = int(f[5], 16)
            image.write(int(f[4], 16), bytes(beat[b] for b in range(64) if mask >> b & 1))
            assert mask == (1 << 64) - 1 or int(f[4], 16) + 64 > job.desc.soft_addr + job.desc.g
    length = -(-job.desc.g // 64) * 64
    got = image.read(job.desc.soft_addr, length).tobytes()
    assert got == outcome.soft_bytes + bytes(length - job.desc.g)
    # A far deadline pins the count, the verdict wait and the drain included
    counts = {int(f[3], 16) for f in lines if f[0] == "softbits" and int(f[1], 16) == 4}
    assert counts == {block.iters}

    # Inputs of the soft completion bound after every legal soft line
    for k in (0, 1, 4):
        d, p = jobs[k].desc, jobs[k].params
        assert [f for f in lines if f[0] == "softlat" and int(f[1], 16) == k] == \
            [["softlat", f"{k:x}", "0", f"{-(-d.tbs // 512):x}", f"{d.harq_en:x}"]]
        blocks = [[int(v, 16) for v in f[1:]] for f in lines if f[0] == "softblk" and int(f[1], 16) == k]
        assert blocks == [[k, r, d.qm, p.E(r), p.Ncb, p.fillers_below_ncb] for r in range(p.C)]
    assert not [f for f in lines if f[0] in ("softlat", "softblk") and int(f[1], 16) in (2, 3)]

    regs = {int(a, 16): (int(v, 16), int(m, 16))
            for a, v, m in (line.split() for line in (tmp_path / "expect_regs.txt").read_text().splitlines())}
    assert regs[0x0C8] == (2 + 1 + 1, 0xFFFFFFFF)
    assert regs[0x004][0] == 0x00010005
    assert regs[0x080][0] == 1


def test_drained_columns_from_decoder_inputs():
    desc = Descriptor(tag=1, bg2=1, tbs=3000, g=4000, qm=4, rv=0, pre_iter=2, max_iter=6, offset_ms=1,
                      ms_offset=2, soft_en=1, budget_en=1, min_iter=1)
    outcome, p, _ = _run(desc, snr_db=1.0, seed=8)
    block = outcome.blocks[0]
    for mode in (soft.SOFT_APP, soft.SOFT_EXTRINSIC):
        for count in (None, block.iters - 1):
            got = soft.drained_columns(p.bg, p.zc, block.soft.ch, block.active_ext, mode, kprime=p.Kp,
                                       crc_kind=p.crc_kind, offset_ms=1, ms_offset=2, max_iter=6,
                                       early_term=1, pre_iter=2, kernel_final=block.kernel_final, count=count)
            expect = block.soft.columns(mode, count)
            assert [c for c, _ in got] == list(range(2, 14)) + [10 + r for r in block.active_ext]
            assert all(np.array_equal(a, b) for (_, a), (_, b) in zip(got, expect))
            assert all(len(v) == p.zc and np.all(np.abs(v) <= 127) for _, v in got)


def test_soft_bound_applies_in_a_quiet_case(tmp_path):
    from ym_model.case import generate

    case = {"config": {"seed": 6, "backpressure": 0, "stream_gap": 0},
            "jobs": [{"bg": 1, "A": 8456, "G": 10002, "qm": 2, "snr_db": 4.0, "soft_en": 1, "harq_en": 1,
                      "harq": 0},
                     {"bg": 2, "A": 400, "E": 720, "qm": 4, "error_free": 1, "soft_en": 1, "pre_iter": 1}]}
    builder = generate(case, "soft_bound", tmp_path, report=lambda line: None)
    lines = [line.split() for line in (tmp_path / "expect_jobs.txt").read_text().splitlines()]
    latency = {int(f[1], 16): f[2:] for f in lines if f[0] == "softlat"}
    first = builder.outcomes[builder.main[0].index]
    assert latency[0] == ["1", "11", "1"] and all(b.full_iters for b in first.blocks)

    # A block that ends in a pre-iteration voids the bound
    second = builder.outcomes[builder.main[1].index]
    assert latency[1][0] == str(int(all(b.full_iters for b in second.blocks)))
    assert [f[:3] for f in lines if f[0] == "softblk"] == [["softblk", "0", "0"], ["softblk", "0", "1"],
                                                          ["softblk", "1", "0"]]


SRST_SOFT_JOBS = [
    {"bg": 1, "A": 1000, "E": 2400, "snr_db": 3.0, "soft_en": 1},
    {"bg": 2, "A": 200, "E": 600, "snr_db": 3.0},
    {"bg": 1, "A": 8000, "E": 9600, "qm": 4, "error_free": 1, "soft_en": 1, "soft_mode": 1},
    {"after_reset": 1, "bg": 2, "A": 200, "E": 600, "snr_db": 3.0, "soft_en": 1},
]


@pytest.mark.parametrize("where, line", [({"kind": "soft", "burst": 2}, "soft_reset_at_soft_aw 5"),
                                         ({"kind": "drain", "block": 0}, "soft_reset_at_drain 2")])
def test_soft_reset_in_soft_output(tmp_path, where, line):
    from ym_model.case import generate

    case = {"config": {"seed": 7, "soft_reset": {"at_host": where}}, "jobs": SRST_SOFT_JOBS}
    builder = generate(case, "soft_srst", tmp_path, report=lambda line: None)
    config = (tmp_path / "config.txt").read_text().splitlines()
    assert line in config and "soft_reset_after_completions 2" in config
    assert "soft_reset_pause_beat " + str(sum(j.beats for j in builder.main)) in config

    # The cut job gets no completion, its soft region is not compared and its soft line has K ffffffff
    cut = builder.main[-1]
    assert cut.index not in builder.outcomes
    lines = [line.split() for line in (tmp_path / "expect_jobs.txt").read_text().splitlines()]
    assert lines[-1] == ["soft", "ffffffff", f"{cut.desc.soft_addr:x}", f"{cut.desc.g:x}", "1",
                         f"{-(-cut.desc.g // 64):x}", f"{cut.params.E(0):x}", "1"]
    host = _beats(tmp_path / "expect_host.hex")
    assert not any(_expected_bytes(host, cut.desc.soft_addr, cut.desc.g)[1])
    regs = (tmp_path / "expect_regs.txt").read_text().splitlines()
    assert "0c8 00000000 00000000" in regs


def test_soft_reset_in_soft_output_checks_its_place():
    from ym_model.case import generate

    for where in ({"kind": "soft", "burst": 10}, {"kind": "drain", "block": 1}):
        case = {"config": {"seed": 7, "soft_reset": {"at_host": where}}, "jobs": SRST_SOFT_JOBS}
        with pytest.raises(ValueError):
            generate(case, "soft_srst", "/nonexistent", report=lambda line: None)
    jobs = [dict(job) for job in SRST_SOFT_JOBS]
    jobs[2]["soft_en"] = 0
    case = {"config": {"seed": 7, "soft_reset": {"at_host": {"kind": "drain"}}}, "jobs": jobs}
    with pytest.raises(ValueError):
        generate(case, "soft_srst", "/nonexistent", report=lambda line: None)
