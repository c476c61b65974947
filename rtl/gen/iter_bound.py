"""Stall tables of the iteration bound T_iter."""

import numpy as np
from scipy.optimize import linprog
from scipy.sparse import lil_matrix

import sched_model

CORE_ROWS = 4
KINDS = ("near", "far", "wrap")
NEAR, FAR, WRAP = range(3)
NEGATIVE = -1e18
TOLERANCE = 1e-6
ROUNDS = 400
PATHS_PER_TRACK = 4
RATIO_WEIGHT = 1.0
STALL_WEIGHT = 1e-4


class StateGraph:
    """Every state of the core pipeline between two issue groups, over every pruning.

    A node is the pipeline state when a group may start, with the graph and the layer
    position of the last row issued and, under dual issue, the row that must come next
    because it did not pair. An edge issues one group. From the fourth core row or any
    extension row an iteration can go on with any later extension row or wrap to the first
    core row of either graph, the same block or a new one, so the paths cover every set of
    active extension rows and every block that went before. Pipeline states depend only on
    the layers still in flight, so the graph is finite.
    """

    def __init__(self, graphs, dual, rows, log=print):
        self.graphs = graphs
        self.dual = dual
        self.rows = rows
        self.nodes = []
        self.ids = {}
        self.wraps = []      # (from node, to node, graph, cycles after the first issue, before it)
        self.edges = []      # (from node, to node, positions, cycles)
        self._build()
        log("  %s issue: %d pipeline states, %d groups"
            % ("dual" if dual else "single", len(self.nodes), len(self.edges) + len(self.wraps)))

    def _id(self, node, todo):
        if node not in self.ids:
            self.ids[node] = len(self.nodes)
            self.nodes.append(node)
            todo.append(node)
        return self.ids[node]

    def _row(self, bg2, position):
        return self.rows[(bg2, self.graphs[bg2]["layer_order"][position])]

    def _choices(self, bg2, position, commit):
        """(graph, positions of the group, position after it, row that must follow)."""
        wraps = [(g, (0,), 0, None) for g in range(len(self.graphs))]
        if commit == "wrap":
            return wraps
        if position < CORE_ROWS - 1:
            return [(bg2, (position + 1,), position + 1, None)]
        count = len(self.graphs[bg2]["layer_order"])
        firsts = [commit] if commit is not None else list(range(position + 1, count))
        choices = []
        for a in firsts:
            if not self.dual:
                choices.append((bg2, (a,), a, None))
                continue
            for b in range(a + 1, count):
                if self._row(bg2, a).cols & self._row(bg2, b).cols:
                    choices.append((bg2, (a,), a, b))
                else:
                    choices.append((bg2, (a, b), b, None))
            choices.append((bg2, (a,), a, "wrap"))
        if commit is None:
            choices += wraps
        return choices

    def _build(self):
        todo = []
        self._id((sched_model.CorePipeline(self.dual).key(), None, None, "wrap"), todo)
        while todo:
            node = todo.pop()
            key, bg2, position, commit = node
            start = self.ids[node]

            # Issue each distinct group once from this state
            issued = {}
            for graph, positions, after, follow in self._choices(bg2, position, commit):
                if (graph, positions) not in issued:
                    pipe = sched_model.CorePipeline.restore(key, self.dual, self.rows)
                    group = [self._row(graph, p) for p in positions]
                    if len(group) == 2 and group[0].deg == group[1].deg + 1:
                        group.reverse()
                    cycles, first = pipe.issue(group)
                    issued[(graph, positions)] = (pipe.key(), cycles, first)
                state, cycles, first = issued[(graph, positions)]
                end = self._id((state, graph, after, follow), todo)
                if positions == (0,):
                    self.wraps.append((start, end, graph, cycles - first, first))
                else:
                    self.edges.append((start, end, positions, cycles))


def stall_index(kind, row, rows):
    return kind * rows + row


def case_stalls(order, rows_active, rows):
    """Stall variables that T_iter charges for the active rows of one iteration."""
    active = set(rows_active)
    charged = []
    for p, row in enumerate(order):
        if row not in active:
            continue
        if p == 0:
            charged.append(stall_index(WRAP, rows_active[-1], rows))
        elif order[p - 1] in active:
            charged.append(stall_index(NEAR, row, rows))
        else:
            charged.append(stall_index(FAR, row, rows))
    return charged


class Bound:
    """Longest iterations of one graph in a state graph, against the stall tables.

    An iteration starts at the wrap into the graph's first core row and ends where the wrap
    of the next iteration of the same block issues its first circulant. Its cycles over the
    circulants it issues must not exceed the stall counts it is charged. A budget decision
    only ever starts an iteration that follows a full iteration of the same block, so there
    is one track per last layer position, and an iteration on a track starts from every
    state in which an iteration ended at that position. A last track starts from every
    state, as the first full iteration of a block does. It is reported but not fitted.
    """

    def __init__(self, state_graph, bg2):
        graph = state_graph.graphs[bg2]
        order = graph["layer_order"]
        self.rows = len(order)
        self.none = 3 * self.rows
        deg = [len(c) for c in graph["cols"]]
        local = {}
        position = []
        for n, node in enumerate(state_graph.nodes):
            if node[1] == bg2:
                local[n] = len(position)
                position.append(node[2])
        self.size = len(position)
        self.local = local
        self.position = position

        # Ends, at the wrap of the same block
        ends = {}
        for u, v, g, _, before in state_graph.wraps:
            if g == bg2 and u in local:
                ends[local[u]] = max(ends.get(local[u], NEGATIVE), before)
        self.lasts = sorted(set(position[n] for n in ends))
        self.first_block = len(self.lasts)
        track = {q: i for i, q in enumerate(self.lasts)}
        self.end_track = []
        self.end_node = []
        self.end_base = []
        for n, before in ends.items():
            for t in (track[position[n]], self.first_block):
                self.end_track.append(t)
                self.end_node.append(n)
                self.end_base.append(before)
        self.end_track = np.array(self.end_track, dtype=np.int64)
        self.end_node = np.array(self.end_node, dtype=np.int64)
        self.end_base = np.array(self.end_base, dtype=float)
        self.end_var = np.array([stall_index(WRAP, order[position[n]], self.rows)
                                 for n in self.end_node], dtype=np.int64)

        # Starts, after an iteration of the same block or from any state
        starts = {}
        for u, v, g, after, _ in state_graph.wraps:
            if g != bg2:
                continue
            base = after - deg[order[0]]
            tracks = [self.first_block]
            if u in local:
                tracks.append(track[position[local[u]]])
            for t in tracks:
                starts[(t, local[v])] = max(starts.get((t, local[v]), NEGATIVE), base)
        self.start_track = np.array([t for t, _ in starts], dtype=np.int64)
        self.start_node = np.array([n for _, n in starts], dtype=np.int64)
        self.start_base = np.array(list(starts.values()), dtype=float)

        # Groups inside an iteration, by the layer position they leave
        levels = {}
        for u, v, positions, cycles in state_graph.edges:
            if u not in local:
                continue
            previous = position[local[u]]
            charged = []
            for p in positions:
                kind = NEAR if p - 1 == previous else FAR
                charged.append(stall_index(kind, order[p], self.rows))
                previous = p
            charged += [self.none] * (2 - len(charged))
            extra = cycles - sum(deg[order[p]] for p in positions)
            levels.setdefault(position[local[u]], []).append(
                (local[v], local[u], extra, charged[0], charged[1]))
        self.levels = []
        for level in sorted(levels):
            block = np.array(sorted(levels[level]), dtype=np.int64)
            v = block[:, 0]
            cut = np.concatenate(([0], np.nonzero(np.diff(v))[0] + 1))
            owner = np.repeat(np.arange(len(cut)), np.diff(np.append(cut, len(v))))
            self.levels.append((block[:, 1], v, block[:, 2].astype(float), block[:, 3],
                                block[:, 4], cut, v[cut], owner))

    def longest(self, stall):
        """Longest path value into every node of every track, and the group that reaches it."""
        charge = np.append(np.asarray(stall, dtype=float), 0.0)
        tracks = self.first_block + 1
        value = np.full((tracks, self.size), NEGATIVE)
        np.maximum.at(value, (self.start_track, self.start_node), self.start_base)
        came = np.full((tracks, self.size), -1, dtype=np.int64)
        came_level = np.full((tracks, self.size), -1, dtype=np.int64)
        for index, (u, v, extra, first, second, cut, targets, owner) in enumerate(self.levels):
            gain = value[:, u] + (extra - charge[first] - charge[second])
            best = np.maximum.reduceat(gain, cut, axis=1)
            better = best > value[:, targets] + TOLERANCE
            better &= best > NEGATIVE / 2
            value[:, targets] = np.where(better, best, value[:, targets])
            reached = better[:, owner]
            reached &= gain >= best[:, owner] - TOLERANCE
            t, e = np.nonzero(reached)
            came[t, v[e]] = e
            came_level[t, v[e]] = index
        return value, came, came_level, charge

    def excess(self, stall):
        """Cycles over the bound of the worst iteration at each end, and the paths."""
        value, came, came_level, charge = self.longest(stall)
        reached = value[self.end_track, self.end_node]
        over = reached + self.end_base - charge[self.end_var]
        over[reached <= NEGATIVE / 2] = NEGATIVE
        return over, (value, came, came_level)

    def worst(self, stall):
        """Largest excess after an iteration of the same block, and for a block's first one."""
        over, _ = self.excess(stall)
        first = self.end_track == self.first_block
        return float(over[~first].max()), float(over[first].max())

    def path(self, trace, end):
        """Stall counts charged along the worst iteration into an end, and its cycles."""
        value, came, came_level = trace
        t = self.end_track[end]
        node = self.end_node[end]
        counts = {int(self.end_var[end]): 1}
        total = self.end_base[end]
        while came[t, node] >= 0:
            u, _, extra, first, second = self.levels[came_level[t, node]][:5]
            k = came[t, node]
            for var in (first[k], second[k]):
                if var != self.none:
                    counts[int(var)] = counts.get(int(var), 0) + 1
            total += extra[k]
            node = u[k]
        return counts, float(total + value[t, node])


class SoftWait:
    """Iterations of a soft_en block with early termination, against T_iter.

    Such a block issues the first circulant of an iteration only after the verdict of the
    previous one, so the pipeline is empty when the iteration starts. Its length runs from
    that first issue to the next one and includes the wait for its own verdict, which follows
    from the state in which its last group leaves the pipeline. A budget decision is taken
    before the wait for the previous verdict, so the wait that it must cover follows from
    the state in which the previous iteration ended. That iteration may be the first full
    one of the block and start from any state, so the wait is taken over every state in
    which an iteration can end at the same layer position.
    """

    def __init__(self, state_graph, bg2, info_cols):
        self.bound = Bound(state_graph, bg2)
        order = state_graph.graphs[bg2]["layer_order"]
        inverse = {n: node for node, n in self.bound.local.items()}

        # Cycles from the end of an iteration's last group to the next first issue
        self.ends = sorted(set(int(n) for n in self.bound.end_node))
        self.wait = {}
        for n in self.ends:
            pipe = sched_model.CorePipeline.restore(state_graph.nodes[inverse[n]][0], state_graph.dual,
                                                    state_graph.rows)
            self.wait[n] = (pipe.settle() + info_cols + sched_model.CORE_CRC_LATENCY
                            + sched_model.CORE_RESTART)
        self.wrap_var = {n: stall_index(WRAP, order[self.bound.position[n]], self.bound.rows)
                         for n in self.ends}

        # Wraps into the graph from the empty pipeline
        deg = [len(c) for c in state_graph.graphs[bg2]["cols"]]
        empty = [(self.bound.local[v], after - deg[order[0]])
                 for u, v, g, after, _ in state_graph.wraps
                 if g == bg2 and state_graph.nodes[u][1] is None]
        self.empty_node = np.array([n for n, _ in empty], dtype=np.int64)
        self.empty_base = np.array([b for _, b in empty], dtype=float)

    def worst(self, stall):
        """Cycles over T_iter: (after a verdict wait, decision window, first iteration of a block).

        The first figure is the longest iteration that starts after a wait, the second adds the
        longest wait at the same last position instead of its own, and the third is the longest
        first iteration of a block, which starts from any state and which no decision starts.
        """
        bound = self.bound
        tracks = (bound.start_track, bound.start_node, bound.start_base)
        bound.start_track = np.zeros(len(self.empty_node), dtype=np.int64)
        bound.start_node = self.empty_node
        bound.start_base = self.empty_base
        try:
            after_wait, _, _, charge = bound.longest(stall)
        finally:
            bound.start_track, bound.start_node, bound.start_base = tracks
        any_start = bound.longest(stall)[0][bound.first_block]

        waited = NEGATIVE
        first = NEGATIVE
        reach = {}
        longest_wait = {}
        for n in self.ends:
            q = bound.position[n]
            span = after_wait[0, n] - charge[self.wrap_var[n]]
            if after_wait[0, n] > NEGATIVE / 2:
                waited = max(waited, span + self.wait[n])
                reach[q] = max(reach.get(q, NEGATIVE), span)
            longest_wait[q] = max(longest_wait.get(q, NEGATIVE), self.wait[n])
            if any_start[n] > NEGATIVE / 2:
                first = max(first, any_start[n] - charge[self.wrap_var[n]] + self.wait[n])
        window = max(reach[q] + longest_wait[q] for q in reach)
        return float(waited), float(window), float(first)


def fit(bound, targets, limit, log=print):
    """Stall tables that bound every iteration, as whole counts from 0 to limit.

    The tables minimize the largest ratio of T_iter to the measured cycles over the targets
    (charged stall variables, circulants, measured cycles), and then the sum of the counts.
    Iterations over the bound are added as constraints until none is left, first with a
    linear program and then with whole counts.
    """
    variables = 3 * bound.rows
    paths = []
    seen = set()
    stall = np.zeros(variables)
    integral = False
    ratio = 0.0
    for round_index in range(ROUNDS):
        over, trace = bound.excess(stall)
        over[bound.end_track == bound.first_block] = NEGATIVE
        added = 0
        for end in _worst_ends(bound, over):
            counts, extra = bound.path(trace, end)
            key = (tuple(sorted(counts.items())), extra)
            if key not in seen:
                seen.add(key)
                paths.append((counts, extra))
                added += 1
        if added == 0:
            if integral:
                log("    round %3d  %4d iterations  largest ratio %.3f  whole counts"
                    % (round_index, len(paths), ratio))
                return [int(round(x)) for x in stall]
            integral = True
        ratio, stall = _solve(paths, variables, targets, limit, integral)
        if round_index % 10 == 0:
            log("    round %3d  %4d iterations  largest ratio %.3f%s"
                % (round_index, len(paths), ratio, "  whole counts" if integral else ""))
    raise RuntimeError("stall tables did not converge in %d rounds" % ROUNDS)


def _worst_ends(bound, over):
    """The ends over the bound, worst first, at most a few of each last position."""
    picked = []
    for track in range(bound.first_block):
        ends = np.nonzero((bound.end_track == track) & (over > TOLERANCE))[0]
        picked += list(ends[np.argsort(-over[ends])][:PATHS_PER_TRACK])
    return picked


def _solve(paths, variables, targets, limit, integral):
    """Tables for the iterations found so far: (largest ratio, stall counts)."""
    matrix = lil_matrix((len(paths) + len(targets), 1 + variables))
    upper = []
    for i, (counts, extra) in enumerate(paths):
        for var, n in counts.items():
            matrix[i, 1 + var] = -n
        upper.append(-extra)
    for j, (charged, degree, measured) in enumerate(targets):
        i = len(paths) + j
        for var in charged:
            matrix[i, 1 + var] += 1
        matrix[i, 0] = -measured
        upper.append(-degree)
    cost = np.full(1 + variables, STALL_WEIGHT)
    cost[0] = RATIO_WEIGHT
    whole = np.ones(1 + variables) if integral else np.zeros(1 + variables)
    whole[0] = 0
    result = linprog(cost, A_ub=matrix.tocsr(), b_ub=np.array(upper, float),
                     bounds=[(0, None)] + [(0, limit)] * variables, method="highs",
                     integrality=whole)
    if result.status != 0:
        raise RuntimeError("stall tables: %s" % result.message)
    stall = np.round(result.x[1:]) if integral else result.x[1:]
    return result.x[0], stall


def split(stall, rows):
    """Tables near, far and wrap from one vector of stall counts."""
    return {kind: [int(x) for x in stall[k * rows:(k + 1) * rows]] for k, kind in enumerate(KINDS)}


def join(tables):
    return np.array([x for kind in KINDS for x in tables[kind]], dtype=float)
