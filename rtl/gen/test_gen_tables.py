"""Checks of the generated base-graph tables."""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_tables  # noqa: E402
import iter_bound  # noqa: E402
import sched_model  # noqa: E402
import ym_tables  # noqa: E402


def parsed_package():
    with open(gen_tables.SV_PATH) as f:
        return gen_tables.parse_sv(f.read())


def test_package_matches_py3gpp():
    failures = gen_tables.compare_with_py3gpp(parsed_package())
    assert failures == []


def test_python_tables_match_py3gpp():
    for bg2 in (0, 1):
        fresh = gen_tables.load_graph(bg2)
        assert ym_tables.ROW_COLS[bg2] == fresh["cols"]
        assert ym_tables.ROW_SHIFTS[bg2] == fresh["shifts"]


def test_orders_agree_and_are_legal():
    graphs = ym_tables.graphs()
    for g in graphs:
        g["name"] = gen_tables.GRAPH_NAMES[g["bg2"]]
    assert gen_tables.check_orders(parsed_package(), graphs) == []
    assert ym_tables.LAYER_ORDER[0][0] == 1


def test_package_is_current():
    graphs = ym_tables.graphs()
    for g in graphs:
        g["name"] = gen_tables.GRAPH_NAMES[g["bg2"]]
    with open(gen_tables.SV_PATH) as f:
        assert f.read() == gen_tables.emit_sv(gen_tables.table_values(graphs))


def test_bg1_cycles_per_iteration():
    g = ym_tables.graphs()[0]
    layers = sched_model.build_layers(g, g["layer_order"])
    period, _, run = sched_model.iteration_figures(layers, sched_model.P_WORST)
    print("BG1 every row active at P=%d: %d cycles per iteration" % (sched_model.P_WORST, period))
    assert period <= gen_tables.BG1_TARGET
    assert run.row_reuse_ok()


def test_high_rate_cycles_per_iteration():
    g = ym_tables.graphs()[0]
    layers = sched_model.build_layers(g, ym_tables.layer_order(0, [4]))
    period, _, _ = sched_model.iteration_figures(layers, sched_model.P_WORST)
    print("BG1 core rows and row 4 at P=%d: %d cycles per iteration"
          % (sched_model.P_WORST, period))
    assert period <= gen_tables.THROUGHPUT_TARGET


def test_model_bypass_and_lanes():
    # Two layers sharing column 0: the second reads it in the write cycle
    first = sched_model.Layer(0, [(0, True), (1, True)], [0, 1])
    second = sched_model.Layer(1, [(2, True), (0, True)], [2, 0])
    run = sched_model.simulate([first, second], p=8)
    assert run.layers[0].read_cycles == [0, 1]
    assert run.layers[0].write_cycles == [9, 10]
    assert run.layers[1].read_cycles == [2, 9]
    assert run.layers[1].write_lane != run.layers[0].write_lane or \
        run.layers[1].write_start >= run.layers[0].last_write + 1


def test_core_model_matches_the_core():
    # Cycles per iteration that unit-ym_dec and unit-ym_dec_dual measure on the core
    g = ym_tables.graphs()[0]
    for dual, every_row in ((False, 334), (True, 309)):
        assert sched_model.core_iteration_cycles(g, g["layer_order"], dual) == [every_row] * 3
        assert sched_model.core_iteration_cycles(g, ym_tables.layer_order(0, [4]), dual) == [84] * 3


def test_t_iter_matches_the_fitted_variables():
    # The generated t_iter charges the stall counts that the fit and the check charge
    rng = random.Random(5)
    for g in ym_tables.graphs():
        order = g["layer_order"]
        deg = [len(c) for c in g["cols"]]
        for dual in (0, 1):
            stall = iter_bound.join(g["iter_stall"][dual])
            for _ in range(50):
                ext = rng.sample(order[4:], rng.randint(0, len(order) - 4))
                rows = ym_tables.layer_order(g["bg2"], ext)
                charged = iter_bound.case_stalls(order, rows, len(order))
                expect = sum(deg[r] for r in rows) + sum(stall[v] for v in charged)
                assert ym_tables.t_iter(g["bg2"], dual, ext) == expect


def test_t_iter_bounds_every_state():
    graphs = ym_tables.graphs()
    for g in graphs:
        g["name"] = gen_tables.GRAPH_NAMES[g["bg2"]]
    assert gen_tables.check_stall(graphs, print, []) == []


def test_t_iter_bounds_random_prunings():
    # Every full iteration after the first of a block stays within T_iter, also when the
    # first one waited for its side or between groups and followed another pruning
    rng = random.Random(7)
    for g in ym_tables.graphs():
        core = sched_model.core_rows([g])
        ext = list(range(4, len(g["cols"])))
        for trial in range(80):
            dual = trial % 2
            pipe = sched_model.CorePipeline(bool(dual))
            for _ in range(3):
                active = rng.sample(ext, rng.randint(0, len(ext)))
                rows = ym_tables.layer_order(g["bg2"], active)
                bound = ym_tables.t_iter(g["bg2"], dual, active)
                starts = []
                for iteration in range(4):
                    begin = pipe.t
                    for n, group in enumerate(sched_model.issue_groups(g, rows, bool(dual))):
                        if iteration == 0 and rng.random() < 0.2:
                            pipe.idle(rng.randint(1, 30))
                            begin = pipe.t if n == 0 else begin
                        _, first = pipe.issue([core[(g["bg2"], r)] for r in group])
                        if n == 0:
                            starts.append(begin + first)
                lengths = [b - a for a, b in zip(starts[1:], starts[2:])]
                assert max(lengths) <= bound, (g["bg2"], dual, rows)


def test_soft_wait_bounds_random_prunings():
    # A soft_en block waits for each verdict: the last layer retires, the CRC reads the
    # information columns and the scheduler restarts. Every full iteration after the first
    # stays within T_iter plus T_SOFT_WAIT. The first two trials of a graph run the core rows
    # alone, the longest case.
    limit = gen_tables.package_constant("T_SOFT_WAIT")
    rng = random.Random(11)
    for g in ym_tables.graphs():
        core = sched_model.core_rows([g])
        ext = list(range(4, len(g["cols"])))
        info_cols = g["kernel_cols"] - 4
        for trial in range(60):
            dual = trial % 2
            pipe = sched_model.CorePipeline(bool(dual))
            pipe.idle(rng.randint(0, 20))
            active = rng.sample(ext, rng.randint(0, len(ext))) if trial >= 2 else []
            rows = ym_tables.layer_order(g["bg2"], active)
            bound = ym_tables.t_iter(g["bg2"], dual, active) + limit
            starts = []
            for _ in range(4):
                begin = pipe.t
                for n, group in enumerate(sched_model.issue_groups(g, rows, bool(dual))):
                    _, first = pipe.issue([core[(g["bg2"], r)] for r in group])
                    if n == 0:
                        starts.append(begin + first)
                end = pipe.t
                restart = end + pipe.settle() + info_cols + sched_model.CORE_CRC_LATENCY + \
                    sched_model.CORE_RESTART
                pipe.idle(max(restart - pipe.t, 0))
            lengths = [b - a for a, b in zip(starts[1:], starts[2:])]
            assert max(lengths) <= bound, (g["bg2"], dual, rows)
