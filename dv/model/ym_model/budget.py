# Iteration budget

from dataclasses import dataclass

import numpy as np

from . import crc, tables

T_TAIL = 160
AGE = 8

# Soft output constants of the interface specification (Soft output, Budget)
T_SOFT_WAIT = 51
SOFT_DRAIN_COLS = 66
T_DRAIN_FIXED = 9
T_TAIL_SOFT = T_TAIL + SOFT_DRAIN_COLS + T_DRAIN_FIXED
OUTPUT_WAIT = {1: 32, 2: 96}
TIME_MASK = 0xFFFF_FFFF
RESERVE_MAX = 0xFFFF
FAR = 0x7000_0000


def signed32(value):
    value &= TIME_MASK
    return value - (1 << 32) if value >> 31 else value


STALL_TABLES = ("ITER_STALL_WRAP", "ITER_STALL_NEAR", "ITER_STALL_FAR")


def iter_stalls(bg, dual_issue):
    """Wrap, near and far stall counts of every row, from the generated tables of the RTL."""
    module = tables._generated_tables()
    missing = [name for name in STALL_TABLES if module is None or not hasattr(module, name)]
    if missing:
        raise LookupError(f"rtl/gen/ym_tables.py holds no {', '.join(missing)}, so T_iter cannot be computed")
    counts = []
    for name in STALL_TABLES:
        row_counts = [int(c) for c in getattr(module, name)[int(bool(dual_issue))][bg - 1]]
        if len(row_counts) != tables.ROWS[bg]:
            raise ValueError(f"{name} of BG{bg} lists {len(row_counts)} rows, the graph has {tables.ROWS[bg]}")
        counts.append(row_counts)
    return counts


def t_iter(bg, active_ext, dual_issue=1):
    """Bound of one full iteration over the core rows and the active extension rows.

    Each active layer position adds its circulants and a stall count: the wrap count of the row
    at the last active position for position 0, the near count when the position before is
    active, the far count otherwise.
    """
    wrap, near, far = iter_stalls(bg, dual_issue)
    degree = tables.row_columns(bg)
    order = tables.layer_order(bg, range(tables.CORE_ROWS, tables.ROWS[bg]))
    active = set(range(tables.CORE_ROWS)) | {int(r) for r in active_ext}
    positions = [p for p, row in enumerate(order) if row in active]
    total = 0
    for p in positions:
        row = order[p]
        if p == 0:
            stall = wrap[order[positions[-1]]]
        elif order[p - 1] in active:
            stall = near[row]
        else:
            stall = far[row]
        total += len(degree[row]) + stall
    return total


def t_core(bg, dual_issue=1):
    """Bound of one pre-iteration, which runs the core rows only."""
    return t_iter(bg, [], dual_issue)


def soft_wait(soft_en, early_term):
    """Verdict wait that a soft_en block with early termination adds to every iteration."""
    return T_SOFT_WAIT if soft_en and early_term else 0


def t_tail(soft_en):
    return T_TAIL_SOFT if soft_en else T_TAIL


def iter_bound(bg, active_ext, dual_issue=1, soft_en=0, early_term=0):
    """T_iter of a block as its budget decision uses it, the verdict wait included."""
    return t_iter(bg, active_ext, dual_issue) + soft_wait(soft_en, early_term)


def reserve(blocks_after, cores, unit):
    return -(-int(blocks_after) // cores) * int(unit)


def block_cycles(bg, block, iters, dual_issue=1, soft_en=0, early_term=0):
    """Decoder time of a block at the given number of full iterations, with its tail."""
    wait = soft_wait(soft_en, early_term)
    return (block.pre_run * (t_core(bg, dual_issue) + wait)
            + iters * iter_bound(bg, block.active_ext, dual_issue, soft_en, early_term) + t_tail(soft_en))


def window(relative, bound, reserve_max, horizon, tail=T_TAIL):
    """How far the deadline constrains a block whose full iteration takes bound cycles.

    relative is the deadline minus the TIME written before the first doorbell, and horizon
    bounds the TIME that passes after that write until the case ends.
    """
    if relative < bound + tail:
        return "past"
    if relative - horizon - bound - tail - reserve_max >= 0:
        return "far"
    return "open"


@dataclass
class CountResult:
    count: int          # iteration count in the completion, pre-iterations included
    full: int           # full iterations
    crc_ok: bool
    passed: bool
    stop: bool          # budget-stop bit
    bits: np.ndarray


def result_at(block, count):
    """Decoded bits, crc_ok and verdict of a block stopped after count iterations."""
    if not 1 <= count <= len(block.history):
        raise ValueError(f"count {count} outside the {len(block.history)} iterations the block can run")
    bits, crc_ok = block.history[count - 1]
    return bits, bool(crc_ok), bool(block.verdicts[count - 1])


def block_counts(block, min_iter, where="open"):
    """Every result a budgeted block can report, by the window of its deadline."""
    if block.full_iters == 0:
        bits, crc_ok, passed = result_at(block, block.iters)
        return [CountResult(block.iters, 0, crc_ok, passed, False, bits)]
    natural = block.full_iters
    low = min(int(min_iter), natural)
    fulls = {"past": [low], "far": [natural]}.get(where, range(low, natural + 1))
    results = []
    for full in fulls:
        count = block.pre_run + full
        bits, crc_ok, passed = result_at(block, count)
        results.append(CountResult(count, full, crc_ok, passed, full < natural and not passed, bits))
    return results


def block_span(p, r):
    """Bits of the transport block that block r holds: [start, end)."""
    if p.C == 1:
        return 0, p.A + p.L
    size = p.Kp - 24
    return r * size, (r + 1) * size


def crc_share(p, r, bits):
    """Part of the transport-block CRC register that block r's bits add; the parts XOR to it."""
    start, end = block_span(p, r)
    kind = "24A" if p.tb_crc24 else "16"
    tail = np.zeros(p.A + p.L - end, dtype=np.uint8)
    return crc.remainder(np.concatenate([np.asarray(bits[:end - start], dtype=np.uint8), tail]), kind)


def output_share(p, r, bits):
    """Output bytes that block r's bits fill: first byte, bytes with only its bits set, mask."""
    start, end = block_span(p, r)
    end = min(end, p.A)
    first = start // 8
    last = -(-end // 8)
    field = np.zeros((last - first) * 8, dtype=np.uint8)
    field[start - 8 * first:end - 8 * first] = np.asarray(bits[:end - start], dtype=np.uint8)
    return first, np.packbits(field), last - first


def transport_at(p, block_bits):
    """Output bytes and TB CRC verdict for the given decoded bits of every block."""
    shares = 0
    out = np.zeros(p.A // 8, dtype=np.uint8)
    for r, bits in enumerate(block_bits):
        shares ^= crc_share(p, r, bits)
        first, values, _ = output_share(p, r, bits)
        out[first:first + len(values)] |= values
    return out.tobytes(), shares == 0
