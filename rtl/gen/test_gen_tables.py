"""Checks of the generated base-graph tables."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_tables  # noqa: E402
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
