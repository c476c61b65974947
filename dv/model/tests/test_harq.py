# HARQ layout, companding and combining

import numpy as np

from ym_model import harq
from ym_model.derive import derive
from ym_model.descriptor import Descriptor
from ym_model.memory import ByteMemory
from ym_model.ratematch import rate_recover, scale_llrs
from ym_model.system import Subsystem, completion_entry


def test_compand_levels():
    values = np.arange(-127, 128)
    codes = harq.cmp_encode(values)
    decoded = harq.cmp_decode(codes)
    levels = harq.CMP_LEVELS
    for v, code, back in zip(values, codes, decoded):
        index = code & 0xF
        assert levels[index] <= abs(v) and (index == 15 or levels[index + 1] > abs(v))
        assert (code >> 4) == int(v < 0 and index != 0)
        assert back == np.sign(v) * levels[index]
    assert harq.cmp_encode([0])[0] == 0 and harq.cmp_encode([-1])[0] == 0x11


def test_column_packing():
    rng = np.random.default_rng(2)
    for zc in (2, 15, 64, 65, 208, 384):
        values = rng.integers(-127, 128, zc)
        raw = harq.pack_column(values, zc, False)
        assert len(raw) == 64 * -(-zc // 64) and not raw[zc:].any()
        assert np.array_equal(harq.unpack_column(raw, zc, False), values)
        raw = harq.pack_column(values, zc, True)
        assert len(raw) == 64 * -(-5 * zc // 512)
        assert np.array_equal(harq.unpack_column(raw, zc, True), harq.cmp_decode(harq.cmp_encode(values)))
        bits = int.from_bytes(bytes(raw), "little")
        assert (bits >> 5 * 1) & 0x1F == harq.cmp_encode(values[1:2])[0]
        assert bits >> (5 * zc) == 0


def test_header_layout():
    raw = harq.Header(state=harq.VALID, ndi=1, bg2=1, compand=1, C=8, zc=352, A=26760).pack()
    assert raw[0] == 0x1D and raw[1] == 8
    assert raw[2:4].tobytes() == (352).to_bytes(2, "little")
    assert raw[4:7].tobytes() == (26760).to_bytes(3, "little") and not raw[7:].any()
    assert harq.column_addr(0x1000, 1, 352, 0, 2, 5) == 0x1000 + 2560 + 2 * 66 * 384 + 5 * 384


def _transmission(p, desc, rng, amplitude=127):
    llrs = rng.integers(-amplitude, amplitude + 1, desc.g)
    return np.r_[llrs, np.zeros(-len(llrs) % 64, dtype=np.int64)]


def test_stored_buffer_is_saturating_sum():
    rng = np.random.default_rng(4)
    mem = ByteMemory()
    model = Subsystem(harq_mem=mem, order_source="default")
    base = Descriptor(tag=1, tbs=320, g=700, qm=2, harq_en=1, harq_addr=0x10000, max_iter=1)
    expect = {}
    for rv in (0, 2, 3, 1, 0):
        desc = base.copy(rv=rv)
        p = derive(desc)
        llrs = _transmission(p, desc, rng)
        model.run(desc, llrs)
        soft, rx_map = rate_recover(p, scale_llrs(llrs[:desc.g], 32), desc.qm)
        cols = soft.reshape(-1, p.zc)
        for col in harq.columns_of(rx_map):
            expect[col] = np.clip(expect.get(col, np.zeros(p.zc, dtype=np.int64)) + cols[col], -127, 127)
    header = harq.read_header(mem, 0x10000)
    assert header.state == harq.VALID
    stored = harq.read_map(mem, 0x10000, 0)
    assert harq.columns_of(stored) == sorted(expect)
    for col, values in expect.items():
        raw = mem.read(harq.column_addr(0x10000, 1, p.zc, 0, 0, col), 64)
        assert np.array_equal(harq.unpack_column(raw, p.zc, False), values)


def test_flush_conditions():
    rng = np.random.default_rng(5)
    base = Descriptor(tag=1, tbs=320, g=640, qm=2, harq_en=1, harq_addr=0x40000, max_iter=1)
    changes = [dict(ndi=1), dict(harq_flush=1), dict(tbs=328), dict(bg2=1), dict(compand=1)]
    for change in changes:
        mem = ByteMemory()
        model = Subsystem(harq_mem=mem, order_source="default")
        first = model.run(base, _transmission(None, base, rng))
        assert first.harq_flushed
        again = model.run(base.copy(rv=2), _transmission(None, base, rng))
        assert not again.harq_flushed
        changed = base.copy(rv=2, **change)
        result = model.run(changed, _transmission(None, changed, rng))
        assert result.harq_flushed, change
        assert result.blocks[0].stored_map == 0


def test_ndi_flush_covers_every_block():
    # DR-1: the flush decision is taken once for the whole transport block
    rng = np.random.default_rng(6)
    mem = ByteMemory()
    model = Subsystem(harq_mem=mem, order_source="default")
    x = Descriptor(tag=1, bg2=1, tbs=26760, g=8 * 4800, qm=4, harq_en=1, harq_addr=0, max_iter=1)
    y = x.copy(tbs=4000, g=2 * 2400, ndi=1)
    z = x.copy(ndi=0)
    model.run(x, _transmission(None, x, rng, 40))
    model.run(y, _transmission(None, y, rng, 40))
    result = model.run(z, _transmission(None, z, rng, 40))
    assert result.harq_flushed and all(b.stored_map == 0 for b in result.blocks)


def test_completion_entry_layout():
    class Block:
        def __init__(self, ok, iters):
            self.crc_ok, self.iters = ok, iters
    desc = Descriptor(tag=0xBEEF, cookie=0x1122334455667788)
    raw = completion_entry(desc, 0x30, [Block(True, 3), Block(False, 65)])
    assert len(raw) == 256
    assert raw[0:2] == b"\xef\xbe" and raw[2] == 0x30 and raw[3] == 2
    assert raw[4:6] == (68).to_bytes(2, "little") and raw[6:8] == b"\0\0"
    assert raw[8:16] == (0x1122334455667788).to_bytes(8, "little")
    assert raw[64] == 0x83 and raw[65] == 65 and not any(raw[66:]) and not any(raw[16:64])


def test_bursts_follow_the_bus_rule():
    assert harq.bursts(0x400A00, 105) == [(0x400A00, 8), (0x400C00, 16), (0x401000, 16), (0x401400, 16),
                                          (0x401800, 16), (0x401C00, 16), (0x402000, 16), (0x402400, 1)]
    assert harq.bursts(0x1000, 3) == [(0x1000, 3)]
    assert harq.bursts(0x13C0, 2) == [(0x13C0, 1), (0x1400, 1)]
    assert harq.bursts(0x1000, 40) == [(0x1000, 16), (0x1400, 16), (0x1800, 8)]
    assert harq.runs_of(0b1110011) == [(0, 2), (4, 3)]


def _chase(mem, bus, rng, **change):
    desc = Descriptor(tag=1, tbs=320, g=640, qm=2, harq_en=1, harq_addr=0x40000, max_iter=1, **change)
    model = Subsystem(harq_mem=mem, order_source="default")
    model.harq_bus = bus
    return model.run(desc, _transmission(None, desc, rng))


def test_write_error_keeps_header_updating():
    # DR-4: an error on a data write leaves UPDATING, so the next use flushes
    rng = np.random.default_rng(7)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    first_writes = bus.writes
    bus.write_errors.add(first_writes + 2)
    failed = _chase(mem, bus, rng)
    assert failed.harq_err and not failed.harq_flushed
    assert harq.read_header(mem, 0x40000).state == harq.UPDATING
    again = _chase(mem, bus, rng)
    assert again.harq_flushed and not again.harq_err
    assert harq.read_header(mem, 0x40000).state == harq.VALID


def test_updating_write_error_writes_nothing():
    rng = np.random.default_rng(8)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    image = mem.copy()
    bus.write_errors.add(bus.writes + 1)
    failed = _chase(mem, bus, rng, rv=2)
    assert failed.harq_err
    assert all(np.array_equal(image.data[a], mem.data[a]) for a in image.data)
    assert not _chase(mem, bus, rng, rv=3).harq_flushed


def test_read_errors():
    rng = np.random.default_rng(9)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    bus.read_errors.add(bus.reads + 1)
    header_err = _chase(mem, bus, rng, rv=2)
    assert header_err.harq_err and header_err.harq_flushed
    stored = harq.read_map(mem, 0x40000, 0)
    bus.read_errors.add(bus.reads + 2)
    data_err = _chase(mem, bus, rng, rv=3)
    assert data_err.harq_err and not data_err.harq_flushed
    assert data_err.blocks[0].stored_map == stored


def _writes(bus):
    return [t for t in bus.trace if t[0] == "write"]


def test_maps_then_valid_header():
    rng = np.random.default_rng(10)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    writes = _writes(bus)
    assert writes[0][2:5] == (0x40000, 1, "header updating")
    assert all(t[4].startswith("data") for t in writes[1:-2])
    assert writes[-2][2:5] == (0x40040, 1, "header maps")
    assert writes[-1][2:5] == (0x40000, 1, "header valid")
    assert harq.read_header(mem, 0x40000).state == harq.VALID
    assert harq.read_map(mem, 0x40000, 0) != 0


def test_valid_write_error_keeps_header_updating():
    rng = np.random.default_rng(11)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    count = _chase(mem.copy(), harq.BusCounter("harq"), np.random.default_rng(12), rv=2).harq_writes
    bus.write_errors.add(bus.writes + len(count))
    failed = _chase(mem, bus, np.random.default_rng(12), rv=2)
    assert failed.harq_err and bus.trace[-1][4] == "header valid" and bus.trace[-1][5]
    assert harq.read_header(mem, 0x40000).state == harq.UPDATING
    assert harq.read_map(mem, 0x40000, 0) == failed.blocks[0].stored_map | failed.blocks[0].rx_map
    assert _chase(mem, bus, rng, rv=3).harq_flushed


def test_map_write_error_writes_no_valid():
    rng = np.random.default_rng(14)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    stored = harq.read_map(mem, 0x40000, 0)
    count = _chase(mem.copy(), harq.BusCounter("harq"), np.random.default_rng(15), rv=2).harq_writes
    bus.write_errors.add(bus.writes + len(count) - 1)
    failed = _chase(mem, bus, np.random.default_rng(15), rv=2)
    assert failed.harq_err and bus.trace[-1][4] == "header maps" and bus.trace[-1][5]
    assert harq.read_header(mem, 0x40000).state == harq.UPDATING
    assert harq.read_map(mem, 0x40000, 0) == stored
    assert _chase(mem, bus, rng, rv=3).harq_flushed


def test_data_write_error_writes_no_map():
    rng = np.random.default_rng(13)
    mem = ByteMemory()
    bus = harq.BusCounter("harq")
    _chase(mem, bus, rng, harq_flush=1)
    stored = harq.read_map(mem, 0x40000, 0)
    bus.write_errors.add(bus.writes + 2)
    failed = _chase(mem, bus, rng, rv=2)
    assert failed.harq_err
    assert _writes(bus)[-1][4].startswith("data")
    assert harq.read_map(mem, 0x40000, 0) == stored
    assert harq.read_header(mem, 0x40000).state == harq.UPDATING


def test_map_run_cut_at_1kb():
    # Eight blocks give two map beats, which a base 0x80 below a 1 KB boundary splits
    rng = np.random.default_rng(16)
    base = 0x40380
    desc = Descriptor(tag=1, bg2=1, tbs=26760, g=8 * 4800, qm=4, harq_en=1, harq_addr=base,
                      harq_flush=1, max_iter=1)
    mem = ByteMemory()
    model = Subsystem(harq_mem=mem, order_source="default")
    first = model.run(desc, _transmission(None, desc, rng, 40))
    writes = _writes(model.harq_bus)
    assert [t[2:5] for t in writes[-3:]] == [(base + 0x40, 1, "header maps"), (base + 0x80, 1, "header maps"),
                                            (base, 1, "header valid")]
    assert [harq.read_map(mem, base, r) for r in range(8)] == [b.rx_map for b in first.blocks]

    # An error on the second map burst: the first one lands, no VALID write follows
    retx = desc.copy(rv=2, harq_flush=0)
    count = Subsystem(harq_mem=mem.copy(), order_source="default").run(
        retx, _transmission(None, retx, np.random.default_rng(17), 40)).harq_writes
    model.harq_bus.write_errors.add(model.harq_bus.writes + len(count) - 1)
    failed = model.run(retx, _transmission(None, retx, np.random.default_rng(17), 40))
    assert failed.harq_err and _writes(model.harq_bus)[-1][2:6] == (base + 0x80, 1, "header maps", True)
    new_maps = [b.stored_map | b.rx_map for b in failed.blocks]
    assert [harq.read_map(mem, base, r) for r in range(4)] == new_maps[:4]
    assert [harq.read_map(mem, base, r) for r in range(4, 8)] == [b.rx_map for b in first.blocks[4:]]
    assert harq.read_header(mem, base).state == harq.UPDATING
