#!/usr/bin/env python3
"""Cycle-accurate model of the decoder's layer pipeline."""

import os
import sys
from dataclasses import dataclass, field

WRITE_LANES = 2
LAYER_SLOTS = 3
P_WORST = 8
P_RANGE = (5, 6, 7, 8)


@dataclass
class Layer:
    """One row as issued: reads in read order, kernel writes in write order."""
    row: int
    reads: list          # (column, is_kernel) in issue order
    writes: list         # kernel columns in write order


@dataclass
class LayerTiming:
    row: int
    read_cycles: list
    write_start: int
    write_lane: int
    write_cycles: list
    lane_delay: int      # cycles the write phase waited for a free lane

    @property
    def first_read(self):
        return self.read_cycles[0]

    @property
    def last_read(self):
        return self.read_cycles[-1]

    @property
    def last_write(self):
        return self.write_cycles[-1] if self.write_cycles else self.last_read


@dataclass
class Schedule:
    layers: list = field(default_factory=list)

    @property
    def stalls(self):
        """Issue cycles lost to pending columns."""
        issued = sum(len(t.read_cycles) for t in self.layers)
        return self.layers[-1].last_read - self.layers[0].first_read + 1 - issued

    def max_in_flight(self):
        """Largest number of layers between first read and last write."""
        events = []
        for t in self.layers:
            events.append((t.first_read, 1))
            events.append((t.last_write + 1, -1))
        events.sort()
        count = best = 0
        for _, step in events:
            count += step
            best = max(best, count)
        return best

    def max_lane_delay(self):
        return max(t.lane_delay for t in self.layers)

    def row_reuse_ok(self):
        """A row's next read phase must follow its previous write phase."""
        last_write = {}
        for t in self.layers:
            if t.row in last_write and t.first_read <= last_write[t.row]:
                return False
            last_write[t.row] = t.last_write
        return True


def simulate(layers, p, lanes=WRITE_LANES, slots=LAYER_SLOTS):
    """Issue the layers back to back and return their timing.

    One circulant issues per cycle in read order. A kernel column read stalls
    while the column is pending, that is after the previous reader's read
    issue and before its write, and may issue in the write's own cycle
    (bypass). A layer's write phase starts p cycles after its last read issue,
    or later when both write lanes are busy, and writes one column per cycle
    on the lane that becomes free first. A layer holds one of the slots of
    in-flight layer state from its first read to its last write, and its
    first read waits for a free slot.
    """
    write_cycle = {}
    lane_free = [0] * lanes
    schedule = Schedule()
    cycle = -1
    for index, layer in enumerate(layers):
        reads = []
        for column, kernel in layer.reads:
            cycle += 1
            if not reads and index >= slots:
                cycle = max(cycle, schedule.layers[index - slots].last_write + 1)
            if kernel:
                cycle = max(cycle, write_cycle.get(column, 0))
            reads.append(cycle)

        lane = min(range(lanes), key=lambda k: lane_free[k])
        start = max(cycle + p, lane_free[lane])
        writes = [start + k for k in range(len(layer.writes))]
        for column, when in zip(layer.writes, writes):
            write_cycle[column] = when
        lane_free[lane] = start + len(writes)
        schedule.layers.append(LayerTiming(layer.row, reads, start, lane, writes,
                                           start - (cycle + p)))
    return schedule


def iteration_figures(layers, p, iterations=6, slots=LAYER_SLOTS):
    """Return (steady period, single iteration length, schedule).

    The steady period is the largest distance between the first issues of two
    consecutive back-to-back iterations after the first. The single iteration
    length runs from the first read to the last write of one iteration
    started on an empty pipeline.
    """
    run = simulate(list(layers) * iterations, p, slots=slots)
    count = len(layers)
    starts = [run.layers[k * count].first_read for k in range(iterations)]
    period = max(b - a for a, b in zip(starts[1:], starts[2:]))
    alone = simulate(layers, p, slots=slots)
    single = alone.layers and (max(t.last_write for t in alone.layers)
                               - alone.layers[0].first_read + 1)
    return period, single, run


def build_layers(graph, rows):
    """Layers for the given rows from a graph's read and write orders."""
    layers = []
    for row in rows:
        columns = graph["cols"][row]
        kernel = graph["kernel_cols"]
        reads = [(columns[s], columns[s] < kernel) for s in graph["read_order"][row]]
        writes = [columns[s] for s in graph["write_order"][row]]
        layers.append(Layer(row, reads, writes))
    return layers


def report(graph, name, rows, target=None, p_values=P_RANGE, slots=LAYER_SLOTS, out=print):
    """Print cycles per iteration for each P and return the figures."""
    layers = build_layers(graph, rows)
    circulants = sum(len(layer.reads) for layer in layers)
    figures = {}
    for p in p_values:
        period, single, run = iteration_figures(layers, p, slots=slots)
        figures[p] = (period, single)
        verdict = ""
        if target is not None:
            verdict = "  meets %.1f" % target if period <= target else "  MISSES %.1f" % target
        out("  %-28s P=%d  %3d circulants  %4d cycles/iteration  single %4d"
            "  stalls %3d  in flight %d  lane wait %d%s%s"
            % (name, p, circulants, period, single, period - circulants,
               run.max_in_flight(), run.max_lane_delay(),
               "" if run.row_reuse_ok() else "  ROW REUSE HAZARD", verdict))
    return figures


# ---------------------------------------------------------------------------
# Decoder core as built
#
# The pipeline above is the idealized one that the layer order was searched with. The model
# below follows the core cycle for cycle: a layer's write lane is taken in the cycle after
# its last read at the earliest and writes from six cycles after that (a write latency of
# seven), lanes are taken in the order the layers end their reads, any free layer slot can
# be reused, and a new layer also waits while the termination unit's layer queue holds
# seven entries. Under dual issue two extension rows that share no column issue as a pair,
# the second one cycle behind the first.

CORE_WRITE_START = 6
CORE_QUEUE_LIMIT = 7
CORE_SLOTS = {False: 3, True: 4}
NEVER = 1 << 30

# A soft_en block with early termination starts its next iteration only after the verdict.
# The CRC starts when the iteration's last layer retires, reads one information column per
# cycle and gives the verdict three cycles after the last one. The scheduler registers the
# verdict and refills its three table stages before the first circulant issues.
CORE_CRC_LATENCY = 3
CORE_RESTART = 4


class CoreRow:
    """A row's reads, writes and columns, as the core issues it."""
    __slots__ = ("graph", "row", "reads", "writes", "write_pos", "deg", "cols")

    def __init__(self, graph, row):
        cols = graph["cols"][row]
        kernel = graph["kernel_cols"]
        self.graph = graph["bg2"]
        self.row = row
        self.reads = [(cols[s], cols[s] < kernel) for s in graph["read_order"][row]]
        self.writes = [cols[s] for s in graph["write_order"][row]]
        self.write_pos = {c: i for i, c in enumerate(self.writes)}
        self.deg = len(cols)
        self.cols = frozenset(cols)


class CoreLayer:
    __slots__ = ("row", "first", "push", "pop", "read")

    def __init__(self, row, first, push=None, pop=None):
        self.row = row
        self.first = first
        self.push = push
        self.pop = pop
        self.read = row.write_pos if push is not None else {}

    def last_write(self):
        return NEVER if self.pop is None else self.pop + CORE_WRITE_START + len(self.row.writes) - 1

    def write_at(self, column):
        return NEVER if self.pop is None else self.pop + CORE_WRITE_START + self.row.write_pos[column]


class CorePipeline:
    """Issue, hazard, layer-slot and write-lane state of one decoder core."""

    def __init__(self, dual):
        self.dual = dual
        self.slots = CORE_SLOTS[dual]
        self.t = 0
        self.layers = []
        self.lane_busy = [0, 0]
        self.retire = []
        self.last_retire = -1

    def _lanes(self):
        # The oldest layer whose reads ended takes a lane that frees in this cycle
        t = self.t
        for layer in self.layers:
            if layer.pop is None and layer.push is not None:
                if layer.push >= t:
                    return
                for lane in (0, 1):
                    if t >= self.lane_busy[lane]:
                        layer.pop = t
                        self.lane_busy[lane] = t + len(layer.row.writes)
                        return
                return

    def _can_read(self, column):
        for layer in reversed(self.layers):
            if column in layer.read:
                return layer.write_at(column) <= self.t
        return True

    def _room(self):
        t = self.t
        busy = 0
        entries = sum(1 for r in self.retire if r >= t)
        for layer in self.layers:
            if layer.first < t:
                entries += 1
                if layer.last_write() >= t:
                    busy += 1
        return busy < self.slots and entries < CORE_QUEUE_LIMIT

    def _tick(self):
        # Retire the queue entries of finished layers in order, one per cycle
        self.t += 1
        t = self.t
        while self.layers and self.layers[0].last_write() < t:
            layer = self.layers.pop(0)
            self.last_retire = max(layer.last_write() + 3, self.last_retire + 1)
            self.retire.append(self.last_retire)
        self.retire = [r for r in self.retire if r >= t]

    def issue(self, group):
        """Issue a group of one row or a pair; return (cycles, cycles before the first issue)."""
        a = group[0]
        b = group[1] if len(group) == 2 else None
        length = a.deg if b is None else max(a.deg, b.deg + 1)
        start = self.t
        first = None
        opened = [None, None]
        k = 0
        while k < length:
            self._lanes()
            parts = []
            if k < a.deg:
                parts.append((0, k))
            if b is not None and 1 <= k <= b.deg:
                parts.append((1, k - 1))
            ready = all(not group[s].reads[j][1] or self._can_read(group[s].reads[j][0])
                        for s, j in parts)
            if ready and any(j == 0 for _, j in parts):
                ready = self._room()
            if ready:
                for s, j in parts:
                    if j == 0:
                        opened[s] = CoreLayer(group[s], self.t)
                        self.layers.append(opened[s])
                    column, kernel = group[s].reads[j]
                    if kernel:
                        opened[s].read[column] = True
                    if j == group[s].deg - 1:
                        opened[s].push = self.t
                if first is None:
                    first = self.t - start
                k += 1
            self._tick()
        return self.t - start, first

    def idle(self, cycles):
        """Issue nothing for some cycles, as while a side loads or a result waits."""
        for _ in range(cycles):
            self._lanes()
            self._tick()

    def settle(self):
        """Issue nothing until every layer retires; return the last retire, relative to now."""
        start = self.t
        while self.layers:
            self.idle(1)
        return self.last_retire - start

    def key(self):
        """The state that later issues depend on, relative to the present cycle."""
        t = self.t
        layers = tuple((layer.row.graph, layer.row.row, max(layer.push - t, -1),
                        None if layer.pop is None else layer.pop - t) for layer in self.layers)
        return (layers, tuple(max(b - t, 0) for b in self.lane_busy),
                tuple(r - t for r in self.retire), max(self.last_retire - t, -1))

    @classmethod
    def restore(cls, key, dual, rows):
        pipe = cls(dual)
        layers, busy, retire, last = key
        pipe.layers = [CoreLayer(rows[(g, r)], -1, push, pop) for g, r, push, pop in layers]
        pipe.lane_busy = list(busy)
        pipe.retire = list(retire)
        pipe.last_retire = last
        return pipe


def core_rows(graphs):
    """CoreRow of every row of both graphs, by (graph, row)."""
    return {(g["bg2"], r): CoreRow(g, r) for g in graphs for r in range(len(g["cols"]))}


def issue_groups(graph, rows, dual):
    """Groups of one iteration as ym_sched forms them from the active rows in layer order.

    Two consecutive extension rows that share no column pair under dual issue, greedily
    along the order, and the shorter row goes first when the first has exactly one
    circulant more.
    """
    cols = graph["cols"]
    groups = []
    i = 0
    while i < len(rows):
        a = rows[i]
        if (dual and i + 1 < len(rows) and a >= 4 and rows[i + 1] >= 4
                and not set(cols[a]) & set(cols[rows[i + 1]])):
            b = rows[i + 1]
            if len(cols[a]) == len(cols[b]) + 1:
                a, b = b, a
            groups.append((a, b))
            i += 2
        else:
            groups.append((a,))
            i += 1
    return groups


def core_iteration_cycles(graph, rows, dual, iterations=4, core=None):
    """Cycles from the first issue of each iteration to the next, back to back."""
    core = core or core_rows([graph])
    pipe = CorePipeline(dual)
    starts = []
    for _ in range(iterations):
        begin = pipe.t
        for n, group in enumerate(issue_groups(graph, rows, dual)):
            _, first = pipe.issue([core[(graph["bg2"], r)] for r in group])
            if n == 0:
                starts.append(begin + first)
    return [b - a for a, b in zip(starts, starts[1:])]


def main():
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import ym_tables
    graphs = ym_tables.graphs()
    bg1 = graphs[0]
    print("BG1, every extension row active, single issue")
    report(bg1, "BG1 all rows", bg1["layer_order"], target=1.1 * 316 + 8)
    print("BG1, throughput case (core rows and row 4)")
    report(bg1, "BG1 core + row 4", ym_tables.layer_order(0, [4]), target=79 + 12)
    print("BG2, every extension row active, single issue")
    bg2 = graphs[1]
    circulants = sum(len(c) for c in bg2["cols"])
    report(bg2, "BG2 all rows", bg2["layer_order"], target=1.1 * circulants + 8)


if __name__ == "__main__":
    main()
