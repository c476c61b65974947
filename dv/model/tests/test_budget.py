# Iteration budget: descriptor fields, T_iter, results at every count, case expectations

import numpy as np
import pytest
import yaml

from ym_model import budget, crc, tables
from ym_model.case import generate
from ym_model.derive import derive
from ym_model.descriptor import Descriptor
from ym_model.system import Subsystem, completion_entry
from ym_model.transmit import encode_tb, rate_match_tb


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
    return desc, p, llr


# Descriptor
def test_budget_fields_at_their_bytes():
    desc = Descriptor(tag=1, deadline=0x89ABCDEF, budget_en=1, slot=0xA, min_iter=0x2D,
                      slot_blocks_after=0xFED)
    raw = desc.pack()
    assert raw[20:24] == b"\xef\xcd\xab\x89"
    assert raw[48] == 0xA1 and raw[49] == 0x2D and raw[50:52] == b"\xed\x0f"
    assert raw[52:] == bytes(12)
    assert Descriptor.unpack(raw) == desc


def test_budget_fields_ignore_reserved_bits():
    raw = bytearray(Descriptor(tag=1).pack())
    raw[48], raw[49], raw[51] = 0x0E, 0xC0, 0xF0
    desc = Descriptor.unpack(bytes(raw))
    assert (desc.budget_en, desc.slot, desc.min_iter, desc.slot_blocks_after) == (0, 0, 0, 0)


@pytest.mark.parametrize("budget_en, min_iter, max_iter, legal", [
    (1, 0, 4, False), (1, 5, 4, False), (1, 1, 4, True), (1, 4, 4, True),
    (0, 0, 4, True), (0, 9, 4, True),
])
def test_min_iter_legality(budget_en, min_iter, max_iter, legal):
    desc = Descriptor(tag=1, tbs=320, g=800, qm=2, max_iter=max_iter, budget_en=budget_en, min_iter=min_iter)
    p = derive(desc)
    assert p.legal == legal
    assert ("min_iter" in p.errors) != legal


# Iteration bound
@pytest.mark.parametrize("dual_issue", [0, 1])
def test_iteration_bound_picks_wrap_near_and_far(dual_issue):
    for bg in (1, 2):
        wrap, near, far = budget.iter_stalls(bg, dual_issue)
        assert all(len(t) == tables.ROWS[bg] for t in (wrap, near, far))
        assert all(isinstance(c, int) and c >= 0 for t in (wrap, near, far) for c in t)
        degree = [len(c) for c in tables.row_columns(bg)]
        order = tables.layer_order(bg, range(4, tables.ROWS[bg]))
        core = order[:4]

        # Core rows alone: the wrap count of the last core row, then near counts
        expect = sum(degree[r] for r in core) + wrap[core[-1]] + sum(near[r] for r in core[1:])
        assert budget.t_core(bg, dual_issue) == budget.t_iter(bg, [], dual_issue) == expect

        # Every row: only the first position wraps
        expect = sum(degree) + wrap[order[-1]] + sum(near[r] for r in order[1:])
        assert budget.t_iter(bg, range(4, tables.ROWS[bg]), dual_issue) == expect

        # One row after a gap takes its far count and decides the wrap
        row = order[6]
        expect = sum(degree[r] for r in core) + degree[row] + wrap[row] + sum(near[r] for r in core[1:]) + far[row]
        assert budget.t_iter(bg, [row], dual_issue) == expect

        # The first extension row follows the last core row
        row = order[4]
        expect = sum(degree[r] for r in core) + degree[row] + wrap[row] + sum(near[r] for r in core[1:]) + near[row]
        assert budget.t_iter(bg, [row], dual_issue) == expect


def test_circulant_count_of_both_graphs():
    assert sum(len(c) for c in tables.row_columns(1)) == 316
    assert sum(len(c) for c in tables.row_columns(2)) == 197


def test_reserve_rounds_up_per_core():
    assert budget.reserve(0, 2, 500) == 0
    assert budget.reserve(5, 2, 500) == 1500
    assert budget.reserve(5, 1, 500) == 2500
    assert budget.reserve(4095, 2, 0xFFFF) < 1 << 28


def test_deadline_windows():
    assert budget.window(-5, 100, 0, 1000) == "past"
    assert budget.window(100 + budget.T_TAIL - 1, 100, 0, 1000) == "past"
    assert budget.window(100 + budget.T_TAIL, 100, 0, 1000) == "open"
    assert budget.window(1000 + 100 + budget.T_TAIL + 50, 100, 50, 1000) == "far"
    assert budget.window(1000 + 100 + budget.T_TAIL + 49, 100, 50, 1000) == "open"
    assert budget.signed32(0x8000_0000) == -(1 << 31) and budget.signed32(0x7FFF_FFFF) == (1 << 31) - 1


# Results at a count
@pytest.mark.parametrize("early_term", [0, 1])
def test_history_matches_a_shorter_decode(early_term):
    desc, p, llr = _job(1, 320, 700, snr=-1.0, seed=4, early_term=early_term, max_iter=10)
    full = Subsystem(order_source="default").run(desc, llr).blocks[0]
    assert len(full.history) == full.iters
    for n in range(1, full.iters + 1):
        short = Subsystem(order_source="default").run(desc.copy(max_iter=n), llr).blocks[0]
        bits, crc_ok, passed = budget.result_at(full, n)
        assert np.array_equal(bits, short.bits) and crc_ok == short.crc_ok
        assert passed == short.verdicts[-1]
    assert np.array_equal(budget.result_at(full, full.iters)[0], full.bits)


def test_counts_of_a_failing_block():
    desc, p, llr = _job(1, 320, 700, snr=-4.0, seed=2, early_term=1, max_iter=8)
    block = Subsystem(order_source="default").run(desc, llr).blocks[0]
    assert block.full_iters == 8 and block.pre_run == 0
    counts = budget.block_counts(block, 3)
    assert [c.count for c in counts] == list(range(3, 9))
    assert all(c.stop for c in counts[:-1]) and not counts[-1].stop
    assert [c.count for c in budget.block_counts(block, 3, "past")] == [3]
    assert [c.count for c in budget.block_counts(block, 3, "far")] == [8]
    assert [c.count for c in budget.block_counts(block, 8)] == [8]


def test_counts_with_pre_iterations():
    desc, p, llr = _job(2, 160, 400, snr=-4.0, seed=7, early_term=1, max_iter=4, pre_iter=2)
    block = Subsystem(order_source="default").run(desc, llr).blocks[0]
    assert block.pre_run == 2 and block.full_iters == 4 and block.iters == 6
    counts = budget.block_counts(block, 2)
    assert [(c.count, c.full) for c in counts] == [(4, 2), (5, 3), (6, 4)]


def test_block_that_passes_in_a_pre_iteration_has_one_count():
    desc, p, llr = _job(1, 320, 800, early_term=1, max_iter=8, pre_iter=2)
    block = Subsystem(order_source="default").run(desc, llr).blocks[0]
    assert block.full_iters == 0
    counts = budget.block_counts(block, 4)
    assert [(c.count, c.stop, c.passed) for c in counts] == [(1, False, True)]


def test_early_termination_caps_the_counts():
    desc, p, llr = _job(1, 320, 800, early_term=1, max_iter=8)
    block = Subsystem(order_source="default").run(desc, llr).blocks[0]
    assert block.iters == 1
    assert [c.count for c in budget.block_counts(block, 5)] == [1]
    assert [c.count for c in budget.block_counts(block, 5, "past")] == [1]


def test_passing_verdict_without_early_termination_sets_no_stop():
    desc, p, llr = _job(1, 320, 800, early_term=0, max_iter=6)
    block = Subsystem(order_source="default").run(desc, llr).blocks[0]
    counts = budget.block_counts(block, 1)
    assert [c.count for c in counts] == list(range(1, 7))
    assert not any(c.stop for c in counts) and all(c.passed for c in counts)


@pytest.mark.parametrize("bg, A, G, qm", [(1, 320, 700, 2), (1, 17016, 19800, 6), (2, 4000, 8000, 2)])
def test_shares_rebuild_the_transport_block(bg, A, G, qm):
    desc, p, llr = _job(bg, A, G, qm, snr=0.5, seed=9, early_term=0, max_iter=3)
    job = Subsystem(order_source="default").run(desc, llr)
    out, tb_crc_ok = budget.transport_at(p, [b.bits for b in job.blocks])
    assert out == job.out_bytes and tb_crc_ok == job.tb_crc_ok

    # The shares of every mix of counts XOR to the register over the whole transport block
    rng = np.random.default_rng(3)
    picks = [b.history[int(rng.integers(0, len(b.history)))][0] for b in job.blocks]
    from ym_model.system import transport_bits
    whole = crc.remainder(transport_bits(p, picks), "24A" if p.tb_crc24 else "16")
    parts = 0
    for r, bits in enumerate(picks):
        parts ^= budget.crc_share(p, r, bits)
    assert parts == whole


def test_completion_entry_carries_end_time_and_stops():
    class Block:
        def __init__(self, ok, iters):
            self.crc_ok, self.iters = ok, iters
    desc = Descriptor(tag=0xBEEF, cookie=1)
    raw = completion_entry(desc, 0x40, [Block(False, 2)] * 10, end_time=0x12345678, stops=[0, 9])
    assert raw[16:20] == b"\x78\x56\x34\x12"
    assert raw[224] == 0x01 and raw[225] == 0x02 and not any(raw[226:])


# Case expectations
def _case(jobs, **config):
    settings = {"seed": 5, "backpressure": 0, "stream_gap": 0, "time_base": 0x1000}
    settings.update(config)
    return {"config": settings, "jobs": jobs}


def _lines(path, kind):
    return [line.split()[1:] for line in path.read_text().splitlines() if line.startswith(kind + " ")]


def test_case_writes_budget_fields_and_counts(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "snr_db": -4.0, "max_iter": 6, "budget_en": 1, "min_iter": 2,
           "slot": 3, "deadline": 20000, "slot_blocks_after": "auto"}
    builder = generate(_case([job, dict(job, seed=8), dict(job, budget_en=0)], budget_reserve="auto"),
                       "budget", tmp_path, report=lambda line: None)
    descs = [j.desc for j in builder.jobs]
    assert [d.slot_blocks_after for d in descs] == [2, 1, 0]
    assert all(d.deadline == 0x1000 + 20000 and d.slot == 3 for d in descs)
    assert builder.budget_reserve == max(budget.block_cycles(1, b, 2) for o in list(builder.outcomes.values())[:2]
                                         for b in o.blocks)
    jobs = _lines(tmp_path / "expect_jobs.txt", "job")
    assert [int(j[3]) for j in jobs] == [1, 1, 0]
    counts = _lines(tmp_path / "expect_jobs.txt", "count")
    assert {int(c[0], 16) for c in counts} == {0, 1}
    config = dict(line.split(" ", 1) for line in (tmp_path / "config.txt").read_text().splitlines())
    assert int(config["time_base"], 16) == 0x1000 and int(config["budget_rules"]) == 1

    # Completion bytes that depend on timing or on the counts are left to the testbench
    for addr, mask, data in builder.host.beats():
        if addr == builder.cmpl_base:
            assert not mask >> 16 & 0xF and not mask >> 2 & 1 and not mask >> 4 & 3
            assert mask & 0b1011 == 0b1011


def test_sized_deadline_follows_the_build(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "snr_db": -4.0, "max_iter": 12, "budget_en": 1, "min_iter": 2,
           "slot": 1, "deadline": {"load": 1.5, "margin": 2}}
    case = _case([dict(job) for _ in range(4)])
    two = generate(case, "sized", tmp_path / "two", report=lambda line: None)
    one = generate(case, "sized", tmp_path / "one", report=lambda line: None, build="allout")
    assert one.jobs[0].desc.deadline - 0x1000 > 1.8 * (two.jobs[0].desc.deadline - 0x1000)
    with pytest.raises(ValueError, match="do not fit"):
        generate(_case([dict(job, min_iter=6) for _ in range(4)]), "tight", tmp_path / "t",
                 report=lambda line: None)


def test_raw_deadline_and_illegal_min_iter(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "error_free": 1, "budget_en": 1, "min_iter": 2, "deadline": 500}
    builder = generate(_case([dict(job, raw={"deadline": 0xFFFFFFF0}), dict(job, min_iter=0)]), "raw",
                       tmp_path, report=lambda line: None)
    assert builder.jobs[0].desc.deadline == 0xFFFFFFF0
    assert not builder.jobs[1].params.legal and "min_iter" in builder.jobs[1].params.errors
    jobs = _lines(tmp_path / "expect_jobs.txt", "job")
    assert jobs[1][2] == "0" and jobs[1][3] == "0"


def test_overload_cases_fit_both_builds(tmp_path):
    from pathlib import Path
    cases = Path(__file__).resolve().parents[2] / "tests" / "cases"
    for name in ("budget_overload_one_block", "budget_overload_multi"):
        case = yaml.safe_load((cases / f"{name}.yaml").read_text())
        for build in ("default", "allout"):
            builder = generate(case, name, tmp_path / f"{name}-{build}", report=lambda line: None, build=build)
            assert builder.budget_rules and builder.budget_reserve > 0
            assert all(j.desc.budget_en and j.desc.min_iter < j.desc.max_iter for j in builder.jobs)


def test_raw_bytes_set_reserved_bits(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "error_free": 1, "budget_en": 1, "min_iter": 2, "deadline": 5000,
           "raw_bytes": {48: 0x0F, 49: 0xC3, 51: 0xF0, 60: 0xAA}}
    builder = generate(_case([job]), "raw_bytes", tmp_path, report=lambda line: None)
    desc = builder.jobs[0].desc
    assert (desc.budget_en, desc.slot, desc.min_iter, desc.slot_blocks_after) == (1, 0, 3, 0)
    line = (tmp_path / "host_init.hex").read_text().split()[1]
    raw = bytes.fromhex(line)[::-1]
    assert raw[48] == 0x0F and raw[49] == 0xC3 and raw[51] == 0xF0 and raw[60] == 0xAA
    assert Descriptor.unpack(raw) == desc


def test_sweep_marks_its_first_and_last_job(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "snr_db": -4.0, "seed": 44, "max_iter": 6, "budget_en": 1,
           "min_iter": 2, "slot": 1, "sweep": 1}
    jobs = [dict(job, deadline=d) for d in (-100, 400, 100000)]
    builder = generate(_case(jobs, serial=1), "sweep", tmp_path, report=lambda line: None)
    assert [builder.sweep_role[j.index] for j in builder.jobs] == [2, 1, 3]
    assert [line[-1] for line in _lines(tmp_path / "expect_jobs.txt", "job")] == ["2", "1", "3"]
    assert "time_each_job 1" in (tmp_path / "config.txt").read_text()
    with pytest.raises(ValueError, match="must not decrease"):
        generate(_case(jobs[::-1], serial=1), "sweep", tmp_path / "down", report=lambda line: None)


def test_held_reserve_applies_after_the_soft_reset(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "snr_db": -4.0, "max_iter": 6, "budget_en": 1, "min_iter": 2,
           "slot": 2, "deadline": 9000, "slot_blocks_after": 3}
    case = _case([dict(job), dict(job, after_reset=1)], budget_reserve=100,
                 soft_reset={"at_beat": 4}, soft_reset_held_write={"addr": 0xB4, "value": 700})
    builder = generate(case, "held", tmp_path, report=lambda line: None)
    assert (builder.budget_reserve, builder.reserve_after) == (100, 700)
    config = (tmp_path / "config.txt").read_text()
    assert "soft_reset_held_addr 0xb4" in config and "soft_reset_held_value 0x2bc" in config
    blocks = _lines(tmp_path / "expect_jobs.txt", "block")
    assert int(blocks[-1][3], 16) == budget.reserve(3, 2, 700)


def test_one_block_group_is_not_split_over_cores(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "snr_db": -4.0, "max_iter": 12, "budget_en": 1, "min_iter": 2,
           "slot": 1, "deadline": {"load": 1.0, "margin": 2}}
    two = generate(_case([job]), "one", tmp_path / "two", report=lambda line: None)
    one = generate(_case([job]), "one", tmp_path / "one", report=lambda line: None, build="allout")
    block = list(two.outcomes.values())[0].blocks[0]
    for builder, dual in ((two, 1), (one, 0)):
        relative = builder.jobs[0].desc.deadline - 0x1000
        assert relative > budget.block_cycles(1, block, 12, dual)


def test_soft_blocks_take_the_verdict_wait_and_the_drain(tmp_path):
    job = {"bg": 1, "A": 320, "E": 700, "snr_db": -4.0, "max_iter": 6, "budget_en": 1, "min_iter": 2,
           "slot": 3, "deadline": 20000, "soft_en": 1}
    jobs = [job, dict(job, early_term=0), dict(job, soft_en=0)]
    builder = generate(_case(jobs, budget_reserve="auto"), "soft_budget", tmp_path, report=lambda line: None)
    outcomes = list(builder.outcomes.values())
    bounds = [int(b[2], 16) for b in _lines(tmp_path / "expect_jobs.txt", "block")]
    plain = [budget.t_iter(1, o.blocks[0].active_ext, 1) for o in outcomes]
    assert bounds == [plain[0] + budget.T_SOFT_WAIT, plain[1], plain[2]]
    assert budget.T_TAIL_SOFT == 235
    expect = [budget.block_cycles(1, o.blocks[0], 2, 1, j.get("soft_en", 0), j.get("early_term", 1))
              for j, o in zip(jobs, outcomes)]
    assert expect[0] == budget.block_cycles(1, outcomes[0].blocks[0], 2) + budget.T_TAIL_SOFT - budget.T_TAIL \
        + (outcomes[0].blocks[0].pre_run + 2) * budget.T_SOFT_WAIT
    assert builder.budget_reserve == max(expect)
    config = dict(line.split(" ", 1) for line in (tmp_path / "config.txt").read_text().splitlines())
    assert int(config["budget_rules"]) == 1


def test_soft_deadline_windows():
    bound = 100 + budget.T_SOFT_WAIT
    assert budget.window(bound + budget.T_TAIL_SOFT - 1, bound, 0, 1000, budget.T_TAIL_SOFT) == "past"
    assert budget.window(bound + budget.T_TAIL_SOFT, bound, 0, 1000, budget.T_TAIL_SOFT) == "open"
    assert budget.window(1000 + bound + budget.T_TAIL + 50, bound, 50, 1000, budget.T_TAIL_SOFT) == "open"
    assert budget.window(1000 + bound + budget.T_TAIL_SOFT + 50, bound, 50, 1000, budget.T_TAIL_SOFT) == "far"


def test_constants_match_the_package():
    import re
    from pathlib import Path
    text = (Path(__file__).resolve().parents[3] / "rtl" / "ym_pkg.sv").read_text()
    for name in ("T_TAIL", "T_SOFT_WAIT", "T_DRAIN_FIXED"):
        found = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
        assert found, f"{name} is not a number in the package"
        assert int(found.group(1)) == getattr(budget, name)
