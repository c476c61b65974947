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
