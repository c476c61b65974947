# Decoder behaviour: one layer against a scalar reference, iteration rules

import numpy as np
import pytest

from ym_model import tables
from ym_model.decoder import BlockDecoder
from ym_model.derive import derive
from ym_model.descriptor import Descriptor
from ym_model.system import Subsystem
from ym_model.transmit import encode_tb, rate_match_tb


def _sat(value, limit):
    return max(-limit, min(limit, value))


def _scalar_layer(bg, zc, row, app, c2v_row, ch, offset_ms, beta):
    """One layer lane by lane, written straight from the rules."""
    table = tables.shifts(bg, zc)
    columns = [c for c in tables.row_columns(bg)[row]]
    kernel = [c for c in columns if c < tables.KERNEL_COLS[bg]]
    app = app.copy()
    new_c2v = np.zeros_like(c2v_row)
    ext_c2v = np.zeros(zc, dtype=np.int64)
    parity_ok = True
    scale = (lambda m: min(31, max(0, m - beta))) if offset_ms else (lambda m: min(31, (3 * m) // 4))
    for lane in range(zc):
        v2c = []
        for k, c in enumerate(kernel):
            v2c.append(_sat(int(app[c, (lane + table[row, c]) % zc]) - int(c2v_row[k, lane]), 127))
        if row >= 4:
            e = tables.ext_column(bg, row)
            v2c.append(int(ch[e, (lane + table[row, e]) % zc]))
        mags = [abs(v) for v in v2c]
        idx = int(np.argmin(mags))
        min1 = mags[idx]
        min2 = min(m for j, m in enumerate(mags) if j != idx)
        sign = 0
        for v in v2c:
            sign ^= int(v < 0)
        parity = 0
        for j, v in enumerate(v2c):
            mag = scale(min2) if j == idx else scale(min1)
            out = -mag if sign ^ int(v < 0) else mag
            if j < len(kernel):
                new = _sat(v + out, 127)
                app[kernel[j], (lane + table[row, kernel[j]]) % zc] = new
                new_c2v[j, lane] = out
                parity ^= int(new < 0)
            else:
                ext_c2v[lane] = out
                parity ^= int(v + out < 0)
        parity_ok &= parity == 0
    return app, new_c2v, ext_c2v, parity_ok


@pytest.mark.parametrize("bg, zc", [(1, 5), (1, 16), (2, 7), (2, 15)])
@pytest.mark.parametrize("offset_ms, beta", [(0, 0), (1, 2)])
def test_layer_matches_scalar_reference(bg, zc, offset_ms, beta):
    rng = np.random.default_rng(zc * 7 + offset_ms)
    dec = BlockDecoder(bg, zc, 10, "16", offset_ms, beta, order_source="default")
    kernel = tables.KERNEL_COLS[bg]
    for row in (0, 1, 3, 4, 9, tables.ROWS[bg] - 1):
        ch = rng.integers(-31, 32, (tables.COLS[bg], zc))
        app = rng.integers(-127, 128, (kernel, zc))
        app[:, :3] = rng.choice([-127, 127, 0], (kernel, 3))
        degree = len(dec.rows[row].kcols)
        c2v_row = rng.integers(-31, 32, (degree, zc))
        expect_app, expect_c2v, expect_ext, expect_ok = _scalar_layer(bg, zc, row, app, c2v_row, ch,
                                                                      offset_ms, beta)
        state = {"app": app.copy(), "ch": ch, "written": np.zeros(kernel, dtype=bool), "changed": False,
                 "c2v": [np.zeros((len(r.kcols), zc), dtype=np.int64) for r in dec.rows],
                 "c2v_ext": np.zeros((len(dec.rows), zc), dtype=np.int64)}
        state["c2v"][row] = c2v_row.copy()
        ok = dec._layer(row, state)
        assert np.array_equal(state["app"], expect_app)
        assert np.array_equal(state["c2v"][row], expect_c2v)
        assert np.array_equal(state["c2v_ext"][row], expect_ext)
        assert ok == expect_ok


def _job(bg, A, G, qm=2, snr=None, seed=1, **fields):
    rng = np.random.default_rng(seed)
    desc = Descriptor(tag=1, bg2=bg - 1, tbs=A, g=G, qm=qm, **fields)
    p = derive(desc)
    bits = rng.integers(0, 2, A)
    _, coded = encode_tb(bits, bg)
    tx = rate_match_tb(coded, p, desc)
    if snr is None:
        llr = np.where(tx == 1, -40, 40)
    else:
        sigma = np.sqrt(1 / (2 * 10 ** (snr / 10)))
        llr = np.clip(np.round(4 * 2 * ((1 - 2.0 * tx) + rng.normal(0, sigma, len(tx))) / sigma**2), -128, 127)
    llr = np.r_[llr.astype(np.int64), np.zeros(-len(llr) % 64, dtype=np.int64)]
    return desc, p, bits, llr


@pytest.mark.parametrize("bg, A, G, qm", [
    (1, 24, 120, 2), (1, 304, 800, 2), (1, 4400, 6000, 6), (1, 8000, 9600, 8), (1, 17016, 19800, 6),
    (2, 72, 200, 4), (2, 200, 600, 2), (2, 2000, 3000, 4), (2, 7992, 10800, 4),
])
@pytest.mark.parametrize("offset_ms", [0, 1])
def test_error_free_decodes_in_one_iteration(bg, A, G, qm, offset_ms):
    desc, p, bits, llr = _job(bg, A, G, qm, early_term=1, max_iter=8, offset_ms=offset_ms, ms_offset=1)
    job = Subsystem().run(desc, llr)
    assert [b.iters for b in job.blocks] == [1] * p.C
    assert job.tb_crc_ok and job.out_bytes == np.packbits(bits).tobytes()


def test_pre_iteration_passes_on_core_rows():
    desc, p, bits, llr = _job(1, 320, 800, early_term=1, max_iter=8, pre_iter=2)
    assert p.kernel_final(0)
    job = Subsystem(order_source="default").run(desc, llr)
    assert job.blocks[0].iters == 1 and job.blocks[0].crc_ok


def test_pre_iterations_skipped_without_early_term():
    desc, p, bits, llr = _job(2, 200, 480, qm=4, snr=2.0, seed=3, early_term=0, max_iter=5)
    first = Subsystem(order_source="default").run(desc.copy(pre_iter=0), llr)
    second = Subsystem(order_source="default").run(desc.copy(pre_iter=2), llr)
    assert first.out_bytes == second.out_bytes and first.completion == second.completion
    assert first.blocks[0].iters == 5


def test_pre_iterations_need_kernel_final():
    # rv2 starts away from k0 = 0, so no pre-iteration may run
    desc, p, bits, llr = _job(1, 320, 2400, qm=4, snr=-4.0, seed=5, early_term=1, max_iter=3,
                              pre_iter=2, rv=2)
    job = Subsystem(order_source="default").run(desc, llr)
    assert not p.kernel_final(0) and job.blocks[0].iters == 3


def test_iteration_bound_with_pre_iterations():
    desc, p, bits, llr = _job(2, 160, 400, snr=-4.0, seed=7, early_term=1, max_iter=4, pre_iter=2)
    job = Subsystem(order_source="default").run(desc, llr)
    assert p.kernel_final(0)
    assert job.blocks[0].iters == 6 and not job.blocks[0].crc_ok


def test_core_order_meets_punctured_columns_one_at_a_time():
    for bg in (1, 2):
        updated = set()
        for row in tables.core_order(bg):
            punctured = {0, 1} & set(tables.row_columns(bg)[row])
            assert len(punctured - updated) <= 1, (bg, row)
            updated |= punctured


def test_inactive_rows_are_not_scheduled():
    dec = BlockDecoder(1, 8, 100, "16", order_source="default")
    assert tables.layer_order(1, [7, 4], "default") == [1, 0, 2, 3, 4, 7]
    ch = np.zeros((68, 8), dtype=np.int64)
    result = dec.decode(ch, [], early_term=0, max_iter=2)
    assert result.iters == 2


def test_generated_tables_match_py3gpp():
    module = tables._generated_tables()
    assert module is not None, "rtl/gen/ym_tables.py with layer_order is required"
    for bg in (1, 2):
        g = bg - 1
        assert [list(c) for c in tables.row_columns(bg)] == [list(c) for c in module.ROW_COLS[g]]
        for ils in range(8):
            table = tables.base_graph(bg, ils)
            for row, columns in enumerate(module.ROW_COLS[g]):
                assert list(module.ROW_SHIFTS[g][ils][row]) == [int(table[row, c]) for c in columns]
        order = tables.layer_order(bg, range(4, tables.ROWS[bg]))
        assert sorted(order) == list(range(tables.ROWS[bg]))
