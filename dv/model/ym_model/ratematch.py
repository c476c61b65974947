# Bit de-interleaving and rate recovery

import numpy as np

SEGMENT = 64
LLR_MAX = 127


def sat(values, limit=LLR_MAX):
    return np.clip(values, -limit, limit)


def scale_llrs(raw, llr_scale):
    """Per-job scaling: sat127(floor((x * llr_scale + 16) / 32))."""
    x = np.asarray(raw, dtype=np.int64)
    return sat((x * int(llr_scale) + 16) >> 5).astype(np.int16)


def buffer_sequence(p):
    """Non-filler circular-buffer positions in transmission order from k0."""
    order = np.concatenate([np.arange(p.k0, p.Ncb), np.arange(0, p.k0)])
    filler = (order >= p.filler_lo) & (order < p.filler_hi)
    return order[~filler]


def positions(p, E):
    """Circular-buffer position of every rate-matching index e < E."""
    sequence = buffer_sequence(p)
    if E and not len(sequence):
        raise ValueError("circular buffer holds no transmitted position")
    return sequence[np.arange(E) % len(sequence)] if E else np.zeros(0, dtype=np.int64)


def deinterleave(block, qm):
    """Index e = j E/qm + i from the block's LLR f[i qm + j]."""
    block = np.asarray(block)
    return block.reshape(-1, qm).T.ravel()


def interleave(e_bits, qm):
    """Inverse of deinterleave: f[i qm + j] = e[j E/qm + i]."""
    e_bits = np.asarray(e_bits)
    return e_bits.reshape(qm, -1).T.ravel()


def segment_order(E, qm):
    """Rate-matching indices e in the order the row segments are emitted."""
    rows = E // qm
    offset = np.arange(rows)
    row = np.arange(qm)
    grid_row = np.repeat(row, rows)
    grid_off = np.tile(offset, qm)
    keys = np.lexsort((grid_off % SEGMENT, grid_row, grid_off // SEGMENT))
    return (grid_row * rows + grid_off)[keys]


def accumulate(size, pos, values):
    """soft[p] = sat127(soft[p] + y) applied in the given order."""
    soft = np.zeros(size, dtype=np.int16)
    if not len(pos):
        return soft
    by_pos = np.argsort(pos, kind="stable")
    sorted_pos = pos[by_pos]
    starts = np.r_[0, np.nonzero(np.diff(sorted_pos))[0] + 1]
    group_start = np.repeat(starts, np.diff(np.r_[starts, len(pos)]))
    rank = np.empty(len(pos), dtype=np.int64)
    rank[by_pos] = np.arange(len(pos)) - group_start
    for k in range(int(rank.max()) + 1):
        sel = rank == k
        target = pos[sel]
        soft[target] = sat(soft[target].astype(np.int32) + values[sel])
    return soft


def rate_recover(p, block_llrs, qm):
    """Soft buffer (Ncb positions) and the received-column map of one block.

    block_llrs are the E scaled LLRs of the block in stream order.
    """
    E = len(block_llrs)
    y = deinterleave(np.asarray(block_llrs, dtype=np.int32), qm)
    pos = positions(p, E)
    order = segment_order(E, qm)
    soft = accumulate(p.Ncb, pos[order], y[order])
    rx_map = 0
    for col in np.unique(pos // p.zc).tolist():
        rx_map |= 1 << int(col)
    return soft, rx_map


def rate_match(d, p, E, qm):
    """Transmit side: E bits from the coded block d (N values, fillers any)."""
    e_bits = np.asarray(d)[positions(p, E)]
    return interleave(e_bits, qm)
