#!/usr/bin/env python3
"""Base-graph table generator."""

import argparse
import ast
import itertools
import math
import os
import random
import re
import sys
import time

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _load_basegraph

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import iter_bound  # noqa: E402
import sched_model  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(HERE))
SV_PATH = os.path.join(ROOT, "rtl", "ym_bg_pkg.sv")
PKG_PATH = os.path.join(ROOT, "rtl", "ym_pkg.sv")
PY_PATH = os.path.join(HERE, "ym_tables.py")

NUM_SETS = 8
MAX_ROWS = 46
MAX_DEG = 19
CORE_ROWS = 4
GRAPH_NAMES = ("BG1", "BG2")
GRAPH_ROWS = (46, 42)
GRAPH_COLS = (68, 52)
KERNEL_COLS = (26, 14)
PUNCTURED = (0, 1)

# Widths, matching ym_pkg
COL_W = 7
ROW_W = 6
ZC_W = 9
ILS_W = 3
DEG_W = 5
SLOT_W = 5
EXP_W = 4
STALL_W = 5

# Search settings, fixed so the result is reproducible
SEED = 20260
SEARCH_STEPS = 4000
P_SEARCH = sched_model.P_WORST

# Target of the requirements for BG1 with every extension row active
BG1_TARGET = 1.1 * 316 + 8
THROUGHPUT_TARGET = 79 + 12

# Largest ratio of the iteration bound T_iter to a measured iteration that the
# specification aims at, with every extension row active and in the high-rate case
T_ITER_RATIO = 1.1


# ---------------------------------------------------------------------------
# Base graphs


def load_graph(bg2):
    """Columns and V values of one base graph, one list entry per row."""
    rows, kernel = GRAPH_ROWS[bg2], KERNEL_COLS[bg2]
    matrices = [_load_basegraph(ils, 2 if bg2 else 1) for ils in range(NUM_SETS)]
    cols = []
    for row in range(rows):
        present = [int(c) for c in np.nonzero(matrices[0][row] >= 0)[0]]
        for m in matrices[1:]:
            if [int(c) for c in np.nonzero(m[row] >= 0)[0]] != present:
                raise ValueError("%s row %d differs between sets" % (GRAPH_NAMES[bg2], row))
        kernel_part = [c for c in present if c < kernel]
        ext_part = [c for c in present if c >= kernel]
        if row < CORE_ROWS and ext_part:
            raise ValueError("core row %d holds an extension column" % row)
        if row >= CORE_ROWS and ext_part != [kernel - CORE_ROWS + row]:
            raise ValueError("row %d has an unexpected extension column" % row)
        cols.append(kernel_part + ext_part)
    shifts = [[[int(m[row][c]) for c in cols[row]] for row in range(rows)] for m in matrices]
    return {"bg2": bg2, "name": GRAPH_NAMES[bg2], "kernel_cols": kernel,
            "cols": cols, "shifts": shifts}


def lift_sizes():
    """(Zc, set index, exponent) for the 51 lifting sizes, ascending Zc."""
    table = []
    for ils, sizes in enumerate(getZarray()):
        for zc in sizes:
            exp = int(round(math.log2(zc // sizes[0])))
            table.append((int(zc), ils, exp))
    table.sort()
    return table


# ---------------------------------------------------------------------------
# Layer order and per-row column orders


def core_orders(graph):
    """Core row orders in which no row meets both punctured columns first."""
    valid = []
    for order in itertools.permutations(range(CORE_ROWS)):
        touched = False
        ok = True
        for row in order:
            hits = [c for c in PUNCTURED if c in graph["cols"][row]]
            if len(hits) == len(PUNCTURED) and not touched:
                ok = False
                break
            touched = touched or bool(hits)
        if ok:
            valid.append(list(order))
    return valid


def scenarios(core, ext):
    """Layer sequences a static column order must serve, each run cyclically.

    Every extension row active, the core rows with the first extension row
    (the high-rate case) and the core rows alone (a pre-iteration).
    """
    return [core + ext, core + ext[:1], list(core)]


def _distances(cols, sequence, step):
    """For each position and column, layers to the nearest reader in a direction."""
    n = len(sequence)
    result = []
    for i in range(n):
        row_dist = {}
        for c in cols[sequence[i]]:
            for k in range(1, n + 1):
                if c in cols[sequence[(i + step * k) % n]]:
                    row_dist[c] = k
                    break
        result.append(row_dist)
    return result


def column_orders(graph, sequences):
    """Static read and write order (slot lists) of every row.

    A row writes first the columns that the nearest following layer reads,
    over all sequences, and reads last the columns that the nearest preceding
    layer still has pending, in that layer's write order. The extension
    column is read first because it is never pending.
    """
    cols = graph["cols"]
    kernel = graph["kernel_cols"]
    big = 10 ** 6
    forward = [_distances(cols, s, 1) for s in sequences]
    backward = [_distances(cols, s, -1) for s in sequences]
    rows = sorted(set(r for s in sequences for r in s))

    writes = {}
    for row in rows:
        def write_key(c, row=row):
            nearest = min(forward[k][i].get(c, big)
                          for k, s in enumerate(sequences)
                          for i, r in enumerate(s) if r == row)
            return (nearest, c)
        writes[row] = sorted((c for c in cols[row] if c < kernel), key=write_key)

    reads = {}
    for row in rows:
        def read_key(c, row=row):
            if c >= kernel:
                return (-big, 0)
            worst = (-big, 0)
            for k, s in enumerate(sequences):
                for i, r in enumerate(s):
                    if r != row:
                        continue
                    back = backward[k][i].get(c)
                    if back is None:
                        continue
                    writer = s[(i - back) % len(s)]
                    worst = max(worst, (-back, writes[writer].index(c)))
            return worst
        reads[row] = sorted(cols[row], key=read_key)

    read_slots, write_slots = [], []
    for row in range(len(cols)):
        order_r = reads.get(row, cols[row])
        order_w = writes.get(row, [c for c in cols[row] if c < kernel])
        read_slots.append([cols[row].index(c) for c in order_r])
        write_slots.append([cols[row].index(c) for c in order_w])
    return read_slots, write_slots


def with_orders(graph, core, ext):
    """Copy of the graph with its layer order and column orders filled in."""
    result = dict(graph)
    result["layer_order"] = core + ext
    result["read_order"], result["write_order"] = column_orders(graph, scenarios(core, ext))
    return result


def figures(graph, rows, p):
    layers = sched_model.build_layers(graph, rows)
    period, single, _ = sched_model.iteration_figures(layers, p, iterations=4)
    return period, single


def cost(graph, core, ext):
    """Search cost at the worst-case P: every row active first, then high rate."""
    full = with_orders(graph, core, ext)
    period, single = figures(full, core + ext, P_SEARCH)
    high_rate, _ = figures(full, core + ext[:1], P_SEARCH)
    return (period * 8 + single + high_rate * 2, full)


def search_order(graph, log):
    """Anneal the core order and extension order with the schedule model."""
    rng = random.Random(SEED + graph["bg2"])
    cores = core_orders(graph)
    ext_rows = list(range(CORE_ROWS, GRAPH_ROWS[graph["bg2"]]))

    # Keep the first extension row, so the high-rate case keeps its order
    first, rest = ext_rows[0], ext_rows[1:]
    core = cores[0]
    current = list(rest)
    current_cost = cost(graph, core, [first] + current)[0]
    best = (current_cost, core, list(current))
    for step in range(SEARCH_STEPS):
        temperature = 2.0 * (1 - step / SEARCH_STEPS) + 0.05
        candidate_core, candidate = core, list(current)
        move = rng.random()
        i, j = sorted(rng.sample(range(len(candidate)), 2))
        if move < 0.05:
            candidate_core = rng.choice(cores)
        elif move < 0.40:
            candidate[i], candidate[j] = candidate[j], candidate[i]
        elif move < 0.70:
            candidate[i:j + 1] = candidate[i:j + 1][::-1]
        else:
            candidate.insert(j, candidate.pop(i))
        value = cost(graph, candidate_core, [first] + candidate)[0]
        if value <= current_cost or rng.random() < math.exp((current_cost - value) / temperature):
            core, current, current_cost = candidate_core, candidate, value
            if value < best[0]:
                best = (value, core, list(current))
        if step % 1000 == 0:
            log("  %s search step %4d  best cost %d" % (graph["name"], step, best[0]))
    _, core, rest = best
    return with_orders(graph, core, [first] + rest)


# ---------------------------------------------------------------------------
# Stall counts of the iteration bound


SCHEDULES = ("single", "dual")


def bound_cases(graph):
    """Rows of the cases the bound is fitted to: every row active, and the high-rate case."""
    order = graph["layer_order"]
    return [("every row", list(order)), ("core rows and row 4", order[:CORE_ROWS] + [CORE_ROWS])]


def bound_targets(graph, dual, core):
    """(case, charged stall variables, circulants, measured cycles) of the fitted cases."""
    order = graph["layer_order"]
    deg = [len(c) for c in graph["cols"]]
    targets = []
    for name, rows in bound_cases(graph):
        measured = max(sched_model.core_iteration_cycles(graph, rows, dual, core=core))
        targets.append((name, iter_bound.case_stalls(order, rows, len(order)),
                        sum(deg[r] for r in rows), measured))
    return targets


def state_graphs(graphs, log, cache):
    """The state graph of both graphs for each schedule, built once per run."""
    if not cache:
        core = sched_model.core_rows(graphs)
        for dual in (False, True):
            cache.append(iter_bound.StateGraph(graphs, dual, core, log=log))
    return cache


def add_stall(graphs, log, cache):
    log("Fitting the stall tables of the iteration bound")
    states = state_graphs(graphs, log, cache)
    core = sched_model.core_rows(graphs)
    for g in graphs:
        g["iter_stall"] = []
    for dual in (False, True):
        for g in graphs:
            log("  %s %s issue" % (g["name"], SCHEDULES[dual]))
            bound = iter_bound.Bound(states[dual], g["bg2"])
            targets = [t[1:] for t in bound_targets(g, dual, core)]
            stall = iter_bound.fit(bound, targets, (1 << STALL_W) - 1, log=log)
            g["iter_stall"].append(iter_bound.split(stall, len(g["cols"])))


def check_stall(graphs, log, cache):
    """Check that the stall tables bound every iteration and meet the ratio in BG1."""
    failures = []
    for g in graphs:
        for dual in (False, True):
            for kind in iter_bound.KINDS:
                table = g["iter_stall"][dual][kind]
                if len(table) != len(g["cols"]) or min(table) < 0 or max(table) >= 1 << STALL_W:
                    failures.append("%s %s %s stall table has %d entries from %d to %d"
                                    % (g["name"], SCHEDULES[dual], kind, len(table),
                                       min(table), max(table)))
    if failures:
        return failures
    states = state_graphs(graphs, log, cache)
    core = sched_model.core_rows(graphs)
    for dual in (False, True):
        for g in graphs:
            name = "%s %s issue" % (g["name"], SCHEDULES[dual])
            stall = iter_bound.join(g["iter_stall"][dual])
            bound = iter_bound.Bound(states[dual], g["bg2"])
            over, first = bound.worst(stall)
            log("  %s: largest excess over T_iter %d cycles, %d in the first iteration of a block"
                % (name, over, first))
            if over > 0:
                failures.append("%s: an iteration takes %d cycles more than T_iter"
                                % (name, over))
            for case, charged, degree, measured in bound_targets(g, dual, core):
                value = degree + int(sum(stall[v] for v in charged))
                fits = measured <= value <= T_ITER_RATIO * measured
                log("  %s %-20s T_iter %4d  measured %4d  ratio %.3f%s"
                    % (name, case, value, measured, value / measured,
                       "" if fits else "  outside 1 to %.1f" % T_ITER_RATIO))
                if g["bg2"] == 0 and not fits:
                    failures.append("%s %s: T_iter %d, measured %d" % (name, case, value, measured))
    failures += check_soft_wait(graphs, log, states)
    return failures


def package_constant(name):
    with open(PKG_PATH) as f:
        found = re.search(r"localparam\s+int\s+unsigned\s+%s\s*=\s*(\d+)\s*;" % name, f.read())
    if not found:
        raise RuntimeError("%s is not a number in %s" % (name, os.path.relpath(PKG_PATH, ROOT)))
    return int(found.group(1))


def check_soft_wait(graphs, log, states):
    """Check that T_SOFT_WAIT covers the verdict wait of every soft_en iteration."""
    failures = []
    limit = package_constant("T_SOFT_WAIT")
    worst = 0
    log("Verdict wait of soft_en blocks against T_SOFT_WAIT = %d" % limit)
    for dual in (False, True):
        for g in graphs:
            name = "%s %s issue" % (g["name"], SCHEDULES[dual])
            soft = iter_bound.SoftWait(states[dual], g["bg2"], g["kernel_cols"] - CORE_ROWS)
            waited, window, first = soft.worst(iter_bound.join(g["iter_stall"][dual]))
            log("  %s: over T_iter %d cycles after a wait, %d at a decision, %d in the first "
                "iteration of a block" % (name, waited, window, first))
            worst = max(worst, waited, window)
    log("  largest excess %d cycles" % worst)
    if worst > limit:
        failures.append("a soft_en iteration takes %d cycles more than T_iter, T_SOFT_WAIT is %d"
                        % (worst, limit))
    return failures


# ---------------------------------------------------------------------------
# Checks


def check_core_order(graph):
    touched = False
    for row in graph["layer_order"][:CORE_ROWS]:
        hits = [c for c in PUNCTURED if c in graph["cols"][row]]
        if len(hits) == len(PUNCTURED) and not touched:
            return "core row %d meets both punctured columns first" % row
        touched = touched or bool(hits)
    if sorted(graph["layer_order"]) != list(range(GRAPH_ROWS[graph["bg2"]])):
        return "layer order is not a permutation of the rows"
    if sorted(graph["layer_order"][:CORE_ROWS]) != list(range(CORE_ROWS)):
        return "core rows do not come first"
    return None


def check_schedule(graphs, log):
    """Run the schedule model on the frozen orders. Returns a list of failures."""
    failures = []
    bg1, bg2 = graphs
    log("Schedule model, BG1 with every extension row active (target %.1f)" % BG1_TARGET)
    result = sched_model.report(bg1, "BG1 all rows", bg1["layer_order"], target=BG1_TARGET,
                                out=log)
    period, single = result[sched_model.P_WORST]
    if period > BG1_TARGET:
        failures.append("BG1 all rows at P=%d: %d cycles per iteration, target %.1f"
                        % (sched_model.P_WORST, period, BG1_TARGET))
    log("Schedule model, BG1 with every extension row active and %d layer slots"
        % (sched_model.LAYER_SLOTS + 1))
    sched_model.report(bg1, "BG1 all rows", bg1["layer_order"], target=BG1_TARGET,
                       slots=sched_model.LAYER_SLOTS + 1, out=log)

    high_rate = bg1["layer_order"][:CORE_ROWS] + [CORE_ROWS]
    log("Schedule model, BG1 core rows and row 4 (about %d)" % THROUGHPUT_TARGET)
    result = sched_model.report(bg1, "BG1 core + row 4", high_rate, target=THROUGHPUT_TARGET,
                                out=log)
    if result[sched_model.P_WORST][0] > THROUGHPUT_TARGET:
        failures.append("BG1 high-rate case misses %d cycles per iteration" % THROUGHPUT_TARGET)

    log("Schedule model, core rows alone (pre-iteration)")
    sched_model.report(bg1, "BG1 core rows", bg1["layer_order"][:CORE_ROWS], out=log)
    sched_model.report(bg2, "BG2 core rows", bg2["layer_order"][:CORE_ROWS], out=log)

    log("Schedule model, BG2 with every extension row active")
    circulants = sum(len(c) for c in bg2["cols"])
    sched_model.report(bg2, "BG2 all rows", bg2["layer_order"], target=1.1 * circulants + 8,
                       out=log)
    log("Schedule model, BG1 rv0 code rates (rows 4 to 4+m active)")
    for last in (8, 12, 19, 29):
        rows = [r for r in bg1["layer_order"] if r <= last]
        sched_model.report(bg1, "BG1 rows 0..%d" % last, rows, p_values=(sched_model.P_WORST,),
                           out=log)
    return failures


# ---------------------------------------------------------------------------
# SystemVerilog emission


def sv_pattern(values, width):
    if isinstance(values, list):
        return "'{" + ", ".join(sv_pattern(v, width) for v in values) + "}"
    return "%d'd%d" % (width, values)


def sv_array(name, width, dims, values, indent="  "):
    """A localparam array, one innermost list per line."""
    decl = "%slocalparam logic [%s-1:0] %s %s = " % (
        indent, width[0], name, "".join("[%s]" % d for d in dims))

    def render(v, depth):
        if not isinstance(v[0], list):
            return sv_pattern(v, width[1])
        pad = indent + "  " * (depth + 1)
        inner = (",\n" + pad).join(render(x, depth + 1) for x in v)
        return "'{\n" + pad + inner + "\n" + indent + "  " * depth + "}"
    return decl + render(values, 0) + ";\n"


def padded(rows, width, fill=0):
    return [r + [fill] * (width - len(r)) for r in rows]


def table_values(graphs):
    """Every emitted table as nested lists, indexed as in the package."""
    sizes = lift_sizes()
    t = {}
    t["LIFT_ZC"] = [z for z, _, _ in sizes]
    t["LIFT_ILS"] = [i for _, i, _ in sizes]
    t["LIFT_EXP"] = [e for _, _, e in sizes]
    t["NUM_ROWS"] = list(GRAPH_ROWS)
    t["NUM_KERNEL_COLS"] = list(KERNEL_COLS)
    t["ROW_DEG"], t["ROW_KERNEL_DEG"], t["ROW_COL"] = [], [], []
    t["ROW_SHIFT"], t["LAYER_ROW"], t["READ_SLOT"], t["WRITE_SLOT"] = [], [], [], []
    for g in graphs:
        cols = g["cols"] + [[]] * (MAX_ROWS - len(g["cols"]))
        t["ROW_DEG"].append([len(c) for c in cols])
        t["ROW_KERNEL_DEG"].append([len([x for x in c if x < g["kernel_cols"]]) for c in cols])
        t["ROW_COL"].append(padded(cols, MAX_DEG))
        t["ROW_SHIFT"].append([padded(s + [[]] * (MAX_ROWS - len(s)), MAX_DEG)
                               for s in g["shifts"]])
        t["LAYER_ROW"].append(g["layer_order"] + [0] * (MAX_ROWS - len(g["layer_order"])))
        reads = g["read_order"] + [[]] * (MAX_ROWS - len(g["read_order"]))
        writes = g["write_order"] + [[]] * (MAX_ROWS - len(g["write_order"]))
        t["READ_SLOT"].append(padded(reads, MAX_DEG))
        t["WRITE_SLOT"].append(padded(writes, MAX_DEG))
    # Column and shift of each read, so that a reader needs no lookup of the slot first
    t["READ_COL"], t["READ_SHIFT"] = [], []
    for g, slots in enumerate(t["READ_SLOT"]):
        def in_read_order(table, slots=slots):
            return [[table[row][slot] for slot in slots[row]] for row in range(MAX_ROWS)]
        t["READ_COL"].append(in_read_order(t["ROW_COL"][g]))
        t["READ_SHIFT"].append([in_read_order(shifts) for shifts in t["ROW_SHIFT"][g]])
    for kind in iter_bound.KINDS:
        t["ITER_STALL_" + kind.upper()] = [
            [padded([g["iter_stall"][dual][kind]], MAX_ROWS)[0] for g in graphs]
            for dual in (False, True)]
    return t


SV_TABLES = [
    # name, (width expression, literal width), dims, comment
    ("LIFT_ZC", ("ym_pkg::ZC_W", ZC_W), ["NUM_LIFT"], "Lifting sizes in ascending order"),
    ("LIFT_ILS", ("ym_pkg::ILS_W", ILS_W), ["NUM_LIFT"], "Set index of each lifting size"),
    ("LIFT_EXP", ("EXP_W", EXP_W), ["NUM_LIFT"], "Exponent j of Zc = a 2^j"),
    ("NUM_ROWS", ("ym_pkg::ROW_W", ROW_W), ["NUM_GRAPHS"], "Rows per graph"),
    ("NUM_KERNEL_COLS", ("ym_pkg::COL_W", COL_W), ["NUM_GRAPHS"], "Kernel columns per graph"),
    ("ROW_DEG", ("DEG_W", DEG_W), ["NUM_GRAPHS", "MAX_ROWS"], "Circulants per row"),
    ("ROW_KERNEL_DEG", ("DEG_W", DEG_W), ["NUM_GRAPHS", "MAX_ROWS"],
     "Kernel circulants per row, also the number of writes"),
    ("ROW_COL", ("ym_pkg::COL_W", COL_W), ["NUM_GRAPHS", "MAX_ROWS", "MAX_DEG"],
     "Column of each slot, kernel columns ascending, extension column last"),
    ("ROW_SHIFT", ("ym_pkg::ZC_W", ZC_W), ["NUM_GRAPHS", "NUM_SETS", "MAX_ROWS", "MAX_DEG"],
     "Shift value V of each slot per set index"),
    ("LAYER_ROW", ("ym_pkg::ROW_W", ROW_W), ["NUM_GRAPHS", "MAX_ROWS"],
     "Row at each layer position, core rows first"),
    ("READ_SLOT", ("SLOT_W", SLOT_W), ["NUM_GRAPHS", "MAX_ROWS", "MAX_DEG"],
     "Slot of the k-th read of a row"),
    ("WRITE_SLOT", ("SLOT_W", SLOT_W), ["NUM_GRAPHS", "MAX_ROWS", "MAX_DEG"],
     "Slot of the k-th write of a row"),
    ("READ_COL", ("ym_pkg::COL_W", COL_W), ["NUM_GRAPHS", "MAX_ROWS", "MAX_DEG"],
     "Column of the k-th read of a row"),
    ("READ_SHIFT", ("ym_pkg::ZC_W", ZC_W), ["NUM_GRAPHS", "NUM_SETS", "MAX_ROWS", "MAX_DEG"],
     "Shift value V of the k-th read of a row per set index"),
    ("ITER_STALL_WRAP", ("STALL_W", STALL_W), ["NUM_SCHEDULES", "NUM_GRAPHS", "MAX_ROWS"],
     "Stall counts of T_iter at position 0, by the row at the last active position"),
    ("ITER_STALL_NEAR", ("STALL_W", STALL_W), ["NUM_SCHEDULES", "NUM_GRAPHS", "MAX_ROWS"],
     "Stall counts of T_iter at a later position whose previous position is active"),
    ("ITER_STALL_FAR", ("STALL_W", STALL_W), ["NUM_SCHEDULES", "NUM_GRAPHS", "MAX_ROWS"],
     "Stall counts of T_iter at a later position whose previous position is inactive"),
]

SV_HEADER = """\
// Base-graph tables
//
// Generated by rtl/gen/gen_tables.py from the base graphs of 3GPP TS 38.212,
// Tables 5.3.2-2 and 5.3.2-3, as bundled with py3gpp 0.6.0. Do not edit: change
// the generator and run it again. The layer order and the column orders come
// from a search against the schedule model in rtl/gen/sched_model.py, and the
// stall counts of T_iter from every pipeline state of its model of the decoder
// core. Schedule index 0 is single issue and 1 is dual issue.

// Keep the table rows as written
// verilog_format: off

package ym_bg_pkg;

  /* verilator lint_off UNUSEDPARAM */  // Every unit reads only the tables it needs

  localparam int unsigned NUM_GRAPHS = 2;
  localparam int unsigned NUM_SCHEDULES = 2;
  localparam int unsigned NUM_SETS = {num_sets};
  localparam int unsigned NUM_LIFT = ym_pkg::NUM_LIFT_SIZES;
  localparam int unsigned MAX_ROWS = {max_rows};
  localparam int unsigned MAX_DEG = {max_deg};
  localparam int unsigned DEG_W = {deg_w};
  localparam int unsigned SLOT_W = {slot_w};
  localparam int unsigned EXP_W = {exp_w};
  localparam int unsigned STALL_W = {stall_w};
"""

SV_FUNCTIONS = """
  // Two rows share no column
  function automatic logic rows_disjoint(input logic bg2, input logic [ym_pkg::ROW_W-1:0] row_a,
                                         input logic [ym_pkg::ROW_W-1:0] row_b);
    for (int i = 0; i < MAX_DEG; i++) begin
      for (int j = 0; j < MAX_DEG; j++) begin
        if (i < int'(ROW_DEG[bg2][row_a]) && j < int'(ROW_DEG[bg2][row_b]) &&
            ROW_COL[bg2][row_a][i] == ROW_COL[bg2][row_b][j]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Extension rows that can issue together with an extension row
  function automatic logic [MAX_ROWS-1:0] disjoint_rows(input logic bg2,
                                                        input logic [ym_pkg::ROW_W-1:0] row);
    logic [MAX_ROWS-1:0] map;
    map = '0;
    for (int other = ym_pkg::CORE_ROWS; other < MAX_ROWS; other++) begin
      if (int'(row) >= ym_pkg::CORE_ROWS && other != int'(row) && other < int'(NUM_ROWS[bg2])) begin
        map[other] = rows_disjoint(bg2, row, ym_pkg::ROW_W'(other));
      end
    end
    return map;
  endfunction

  // Dual-issue pairs along the layer order
  //
  // Bit k is set when the extension layer at position k pairs with the one at
  // position k + 1. Pairs are taken greedily from the first extension layer, so
  // no position belongs to two pairs.
  function automatic logic [MAX_ROWS-1:0] dual_pairs(input logic bg2);
    logic [MAX_ROWS-1:0] pair_next;
    logic taken;
    pair_next = '0;
    taken = 1'b0;
    for (int pos = ym_pkg::CORE_ROWS; pos + 1 < MAX_ROWS; pos++) begin
      if (taken) begin
        taken = 1'b0;
      end else if (pos + 1 < int'(NUM_ROWS[bg2]) &&
                   rows_disjoint(bg2, LAYER_ROW[bg2][pos], LAYER_ROW[bg2][pos+1])) begin
        pair_next[pos] = 1'b1;
        taken = 1'b1;
      end
    end
    return pair_next;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
"""


def emit_sv(tables):
    text = SV_HEADER.format(num_sets=NUM_SETS, max_rows=MAX_ROWS, max_deg=MAX_DEG,
                            deg_w=DEG_W, slot_w=SLOT_W, exp_w=EXP_W, stall_w=STALL_W)
    for name, width, dims, comment in SV_TABLES:
        text += "\n  // %s\n" % comment
        text += sv_array(name, width, dims, tables[name])
    text += SV_FUNCTIONS
    return text


def parse_sv(text):
    """Read every localparam array of the package back into nested lists."""
    result = {}
    for m in re.finditer(r"localparam logic \[[^\]]+\] (\w+)((?: ?\[\w+\])+) = (.*?);",
                         text, re.S):
        body = re.sub(r"\d+'d(\d+)", r"\1", m.group(3))
        body = body.replace("'{", "[").replace("}", "]")
        result[m.group(1)] = ast.literal_eval(body)
    return result


# ---------------------------------------------------------------------------
# Python emission


PY_TEMPLATE = '''\
"""Base-graph tables for the reference model.

Generated by rtl/gen/gen_tables.py, together with rtl/ym_bg_pkg.sv, from the
base graphs of 3GPP TS 38.212 as bundled with py3gpp 0.6.0. Do not edit.
Graph index 0 is BG1 and 1 is BG2.
"""

CORE_ROWS = {core_rows}
NUM_ROWS = {num_rows}
KERNEL_COLS = {kernel_cols}

# (Zc, set index, exponent), ascending Zc
LIFT_SIZES = {lift_sizes}

# Columns of each row, kernel columns ascending, extension column last
ROW_COLS = {row_cols}

# V of each column of each row, per set index: ROW_SHIFTS[graph][set][row]
ROW_SHIFTS = {row_shifts}

# Rows in layer order, core rows first
LAYER_ORDER = {layer_order}

# Column slots in read order and in write order (kernel columns only)
READ_ORDER = {read_order}
WRITE_ORDER = {write_order}

# Stall counts of the iteration bound T_iter, [schedule][graph][row], schedule 0 single
# issue and 1 dual issue
ITER_STALL_WRAP = {stall_wrap}
ITER_STALL_NEAR = {stall_near}
ITER_STALL_FAR = {stall_far}


def layer_order(bg2, active_ext=None):
    """Rows in layer order, keeping only the active extension rows."""
    order = LAYER_ORDER[bg2]
    if active_ext is None:
        return list(order)
    active = set(active_ext)
    return [r for r in order if r < CORE_ROWS or r in active]


def graphs():
    """Both graphs as dictionaries for the schedule model."""
    return [{{"bg2": g, "kernel_cols": KERNEL_COLS[g], "cols": ROW_COLS[g],
             "shifts": ROW_SHIFTS[g], "layer_order": LAYER_ORDER[g],
             "read_order": READ_ORDER[g], "write_order": WRITE_ORDER[g],
             "iter_stall": [{{"wrap": ITER_STALL_WRAP[s][g], "near": ITER_STALL_NEAR[s][g],
                             "far": ITER_STALL_FAR[s][g]}} for s in (0, 1)]}}
            for g in (0, 1)]


def t_iter(bg2, dual, active_ext=None):
    """Iteration bound of a block: circulants and stall counts of its active positions."""
    order = LAYER_ORDER[bg2]
    rows = layer_order(bg2, active_ext)
    active = set(rows)
    total = 0
    for p, row in enumerate(order):
        if row not in active:
            continue
        if p == 0:
            stall = ITER_STALL_WRAP[dual][bg2][rows[-1]]
        elif order[p - 1] in active:
            stall = ITER_STALL_NEAR[dual][bg2][row]
        else:
            stall = ITER_STALL_FAR[dual][bg2][row]
        total += len(ROW_COLS[bg2][row]) + stall
    return total
'''


def emit_py(graphs):
    def fmt(value):
        return repr(value)
    return PY_TEMPLATE.format(
        core_rows=CORE_ROWS, num_rows=fmt(list(GRAPH_ROWS)), kernel_cols=fmt(list(KERNEL_COLS)),
        lift_sizes=fmt(lift_sizes()), row_cols=fmt([g["cols"] for g in graphs]),
        row_shifts=fmt([g["shifts"] for g in graphs]),
        layer_order=fmt([g["layer_order"] for g in graphs]),
        read_order=fmt([g["read_order"] for g in graphs]),
        write_order=fmt([g["write_order"] for g in graphs]),
        stall_wrap=fmt([[g["iter_stall"][s]["wrap"] for g in graphs] for s in (0, 1)]),
        stall_near=fmt([[g["iter_stall"][s]["near"] for g in graphs] for s in (0, 1)]),
        stall_far=fmt([[g["iter_stall"][s]["far"] for g in graphs] for s in (0, 1)]))


# ---------------------------------------------------------------------------
# Comparison with py3gpp


def compare_with_py3gpp(parsed):
    """Compare the parsed package tables with py3gpp. Returns a list of failures."""
    failures = []
    for bg2 in (0, 1):
        for ils in range(NUM_SETS):
            matrix = _load_basegraph(ils, 2 if bg2 else 1)
            rows, width = matrix.shape
            if (rows, width) != (GRAPH_ROWS[bg2], GRAPH_COLS[bg2]):
                failures.append("%s has shape %s" % (GRAPH_NAMES[bg2], matrix.shape))
                continue
            for row in range(rows):
                deg = parsed["ROW_DEG"][bg2][row]
                entries = {}
                for slot in range(deg):
                    col = parsed["ROW_COL"][bg2][row][slot]
                    entries[col] = parsed["ROW_SHIFT"][bg2][ils][row][slot]
                for col in range(width):
                    want = int(matrix[row][col])
                    got = entries.get(col, -1)
                    if want != got:
                        failures.append("%s set %d row %d col %d: package %d, py3gpp %d"
                                        % (GRAPH_NAMES[bg2], ils, row, col, got, want))
            for row in range(rows, MAX_ROWS):
                if parsed["ROW_DEG"][bg2][row] != 0:
                    failures.append("%s row %d beyond the graph" % (GRAPH_NAMES[bg2], row))
    zlist = sorted(int(z) for s in getZarray() for z in s)
    if parsed["LIFT_ZC"] != zlist:
        failures.append("lifting sizes differ from py3gpp")
    bases = [s[0] for s in getZarray()]
    for zc, ils, exp in zip(parsed["LIFT_ZC"], parsed["LIFT_ILS"], parsed["LIFT_EXP"]):
        if bases[ils] << exp != zc or zc not in getZarray()[ils]:
            failures.append("lifting size %d has set %d exponent %d" % (zc, ils, exp))
    return failures


def check_orders(parsed, graphs):
    """Check the emitted orders are permutations and agree with the Python tables.

    The column and shift of each read must be those of its slot.
    """
    failures = []
    for g in graphs:
        bg2 = g["bg2"]
        problem = check_core_order(g)
        if problem:
            failures.append("%s: %s" % (g["name"], problem))
        rows = GRAPH_ROWS[bg2]
        if parsed["LAYER_ROW"][bg2][:rows] != g["layer_order"]:
            failures.append("%s layer order differs between the package and Python" % g["name"])
        for row in range(rows):
            deg = len(g["cols"][row])
            kdeg = len([c for c in g["cols"][row] if c < g["kernel_cols"]])
            reads = parsed["READ_SLOT"][bg2][row][:deg]
            writes = parsed["WRITE_SLOT"][bg2][row][:kdeg]
            if sorted(reads) != list(range(deg)) or reads != g["read_order"][row]:
                failures.append("%s row %d read order" % (g["name"], row))
            if sorted(writes) != list(range(kdeg)) or writes != g["write_order"][row]:
                failures.append("%s row %d write order" % (g["name"], row))
            for k, slot in enumerate(parsed["READ_SLOT"][bg2][row]):
                shifts = [s[row][slot] for s in parsed["ROW_SHIFT"][bg2]]
                if (parsed["READ_COL"][bg2][row][k] != parsed["ROW_COL"][bg2][row][slot]
                        or [s[row][k] for s in parsed["READ_SHIFT"][bg2]] != shifts):
                    failures.append("%s row %d read %d column or shift" % (g["name"], row, k))
    return failures


def check_files(log, cache=None):
    """Check the committed package and Python module. Returns a list of failures."""
    sys.path.insert(0, HERE)
    import importlib
    import ym_tables
    importlib.reload(ym_tables)
    with open(SV_PATH) as f:
        parsed = parse_sv(f.read())
    log("Parsed %d tables back from %s" % (len(parsed), os.path.relpath(SV_PATH, ROOT)))
    failures = compare_with_py3gpp(parsed)
    log("Compared every entry of BG1 and BG2 for 8 sets with py3gpp: %d mismatches"
        % len(failures))
    graphs = ym_tables.graphs()
    cache = [] if cache is None else cache
    for g in graphs:
        g["name"] = GRAPH_NAMES[g["bg2"]]
        fresh = load_graph(g["bg2"])
        if fresh["cols"] != g["cols"] or fresh["shifts"] != g["shifts"]:
            failures.append("%s Python tables differ from py3gpp" % g["name"])
    failures += check_orders(parsed, graphs)
    for g in graphs:
        for dual in (0, 1):
            for kind in iter_bound.KINDS:
                name = "ITER_STALL_" + kind.upper()
                if parsed[name][dual][g["bg2"]][:len(g["cols"])] != g["iter_stall"][dual][kind]:
                    failures.append("%s %s differs between the package and Python"
                                    % (g["name"], name))
    failures += check_schedule(graphs, log)
    log("Iteration bound T_iter against every state of the core model")
    failures += check_stall(graphs, log, cache)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="check the committed files without searching again")
    parser.add_argument("--emit", action="store_true",
                        help="rewrite the files from the committed orders without searching")
    args = parser.parse_args()
    log = print
    began = time.time()
    cache = []

    if args.emit:
        import ym_tables
        graphs = []
        for g in ym_tables.graphs():
            fresh = load_graph(g["bg2"])
            core, ext = g["layer_order"][:CORE_ROWS], g["layer_order"][CORE_ROWS:]
            graphs.append(with_orders(fresh, core, ext))
        add_stall(graphs, log, cache)
        with open(SV_PATH, "w") as f:
            f.write(emit_sv(table_values(graphs)))
        with open(PY_PATH, "w") as f:
            f.write(emit_py(graphs))
        log("Rewrote the tables from the committed layer order")
    elif not args.check:
        graphs = []
        for bg2 in (0, 1):
            graph = load_graph(bg2)
            log("Searching the layer order of %s" % graph["name"])
            graphs.append(search_order(graph, log))
            log("  %s layer order %s" % (graph["name"], graphs[-1]["layer_order"]))
        add_stall(graphs, log, cache)
        with open(SV_PATH, "w") as f:
            f.write(emit_sv(table_values(graphs)))
        with open(PY_PATH, "w") as f:
            f.write(emit_py(graphs))
        log("Wrote %s and %s" % (os.path.relpath(SV_PATH, ROOT), os.path.relpath(PY_PATH, ROOT)))

    failures = check_files(log, cache)
    for failure in failures:
        log("FAIL " + failure)
    log("Took %.0f s" % (time.time() - began))
    if failures:
        sys.exit(1)
    log("PASS gen_tables")


if __name__ == "__main__":
    main()
