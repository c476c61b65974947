# Soft-output export

from dataclasses import dataclass, field

import numpy as np
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC

from . import tables
from .decoder import BlockDecoder
from .ratematch import interleave, positions
from .transmit import MODULATION

SOFT_APP = 0
SOFT_EXTRINSIC = 1
SOFT_MAX = 127
BEAT = 64


def sat8(values):
    return np.clip(values, -SOFT_MAX, SOFT_MAX)


def drained_column_numbers(bg, active_ext):
    """Base-graph columns a drain carries: kernel columns from 2 on, then the active extension columns."""
    kernel = list(range(2, tables.KERNEL_COLS[bg]))
    return kernel + sorted(tables.ext_column(bg, int(r)) for r in active_ext)


def column_values(bg, zc, ch, state, active_ext, mode):
    """(column, Zc values in natural order) for every drained column of one decoder state."""
    if mode not in (SOFT_APP, SOFT_EXTRINSIC):
        raise ValueError(f"soft_mode {mode} is not 0 or 1")
    ch = np.asarray(ch, dtype=np.int64)
    table = tables.shifts(bg, zc)
    lanes = np.arange(zc)
    kernel = tables.KERNEL_COLS[bg]
    out = []
    for col in range(2, kernel):
        app = state.app[col].astype(np.int64)
        out.append((col, app if mode == SOFT_APP else sat8(app - ch[col])))

    # Row lane l of an extension row carries the message of column lane (l + shift) mod Zc
    for row in sorted(int(r) for r in active_ext):
        col = tables.ext_column(bg, row)
        c2v = np.zeros(zc, dtype=np.int64)
        c2v[(lanes + table[row, col]) % zc] = state.c2v_ext[row].astype(np.int64)
        out.append((col, sat8(ch[col] + c2v) if mode == SOFT_APP else c2v))
    return out


@dataclass
class BlockSoft:
    """What the export of one block needs: its channel values and the kept decoder states."""
    bg: int
    zc: int
    ch: np.ndarray
    active_ext: list
    iters: int
    states: dict = field(default_factory=dict)

    def state_at(self, count=None):
        count = self.iters if count is None else int(count)
        if count not in self.states:
            raise ValueError(f"no decoder state kept after {count} iterations "
                             f"(kept: {sorted(self.states)})")
        return self.states[count]

    def columns(self, mode, count=None):
        return column_values(self.bg, self.zc, self.ch, self.state_at(count), self.active_ext, mode)


def soft_image(p, columns):
    """Circular-buffer soft image of Ncb positions and the mask of positions that can be exported.

    Position k holds column floor(k / Zc) + 2, lane k mod Zc. Filler positions and columns
    that were not drained are left out of the mask.
    """
    image = np.zeros(p.Ncb, dtype=np.int64)
    valid = np.zeros(p.Ncb, dtype=bool)
    for col, values in columns:
        start = (col - 2) * p.zc
        end = min(start + p.zc, p.Ncb)
        if start >= end:
            continue
        image[start:end] = values[:end - start]
        valid[start:end] = True
    valid[p.filler_lo:min(p.filler_hi, p.Ncb)] = False
    return image, valid


def block_stream(p, image, valid, E, qm):
    """The E soft values of a block in packet order: rate matching from k0, then the Qm interleaver."""
    pos = positions(p, E)
    if len(pos) and not valid[pos].all():
        missing = sorted(set(int(k) for k in pos[~valid[pos]]))[:8]
        raise ValueError(f"positions {missing} are sent but were not drained")
    return interleave(image[pos], qm)


def block_soft_bytes(p, block_soft, E, qm, mode, count=None):
    image, valid = soft_image(p, block_soft.columns(mode, count))
    return block_stream(p, image, valid, E, qm).astype(np.int8)


def job_soft_bytes(p, desc, block_softs):
    """The G bytes of a job at soft_addr, every block at its natural end."""
    parts = [block_soft_bytes(p, soft, p.E(r), desc.qm, desc.soft_mode) for r, soft in enumerate(block_softs)]
    return np.concatenate(parts).view(np.uint8) if parts else np.zeros(0, dtype=np.uint8)


def block_byte_offset(p, r):
    """Offset of block r's first byte from soft_addr."""
    return sum(p.E(k) for k in range(r))


# Export order from py3gpp

# n of k0 = floor(n Ncb / N) Zc by rv, TS 38.212 Table 5.4.2.1-2, kept apart from the model's copy
TS_K0_N = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

def _index_image(p, r):
    """Circular-buffer position indices of block r, offset by r Ncb, fillers at -1.

    Only indices go to py3gpp, never soft values, because py3gpp drops every -1 as a filler.
    """
    image = np.arange(p.Ncb, dtype=np.int64) + r * p.Ncb
    image[p.filler_lo:min(p.filler_hi, p.Ncb)] = -1
    return image


def py3gpp_gather(p, desc):
    """Index into the concatenated soft images of the job's blocks for every byte of its stream.

    py3gpp's nrRateMatchLDPC is used where it applies (one layer, Ncb = N), so its k0 and E
    split are independent of the model too. Elsewhere _rateMatch gets k0, Ncb and E computed
    here from TS 38.212 5.4.2.1, on an image cut to Ncb because it tiles its whole input.
    """
    N = tables.N_COLS[p.bg] * p.zc
    if desc.nl == 1 and not desc.lbrm:
        full = np.full((N, p.C), -1, dtype=np.int64)
        for r in range(p.C):
            full[:p.Ncb, r] = _index_image(p, r)
        return nrRateMatchLDPC(full, desc.g, desc.rv, MODULATION[desc.qm], 1).astype(np.int64)
    ncb = min(N, (3 * desc.tbs_lbrm) // (2 * p.C)) if desc.lbrm else N
    k0 = (TS_K0_N[p.bg][desc.rv] * ncb // N) * p.zc
    step = desc.qm * desc.nl
    units = desc.g // step
    parts = []
    for r in range(p.C):
        E = step * (units // p.C) if r < p.C - units % p.C else step * -(-units // p.C)
        parts.append(_rateMatch(_index_image(p, r), E, k0, ncb, desc.qm))
    return np.concatenate(parts).astype(np.int64)


def check_order(p, desc, images):
    """Compare the model's stream with py3gpp's order applied to the same images; return the stream."""
    ours = np.concatenate([block_stream(p, image, valid, p.E(r), desc.qm)
                           for r, (image, valid) in enumerate(images)])
    gather = py3gpp_gather(p, desc)
    if len(gather) != len(ours) or len(ours) != desc.g:
        raise AssertionError(f"py3gpp gives {len(gather)} soft bytes, the model {len(ours)}, G is {desc.g}")
    if np.any(gather < 0):
        raise AssertionError("py3gpp sent a filler position")
    flat = np.concatenate([image for image, _ in images])
    wrong = np.nonzero(ours != flat[gather])[0]
    if len(wrong):
        raise AssertionError(f"soft byte {wrong[0]} and {len(wrong) - 1} more differ from py3gpp's order")
    return ours


def job_images(p, block_softs, mode):
    return [soft_image(p, b.columns(mode)) for b in block_softs]


def decode_block_soft(bg, zc, ch, active_rows, *, kprime, crc_kind, offset_ms=0, ms_offset=0,
                      max_iter=8, early_term=1, pre_iter=0, kernel_final=False, keep="last",
                      order_source="auto"):
    """Decode one block from the decoder's own inputs and keep its states for the export."""
    active = sorted(int(r) for r in active_rows)
    decoder = BlockDecoder(bg, zc, kprime, crc_kind, offset_ms, ms_offset, order_source)
    result = decoder.decode(np.asarray(ch, dtype=np.int32), active, early_term, max_iter, pre_iter,
                            kernel_final, keep)
    return result, BlockSoft(bg, zc, np.asarray(ch, dtype=np.int64), active, result.iters, result.states)


def drained_columns(bg, zc, ch, active_rows, soft_mode, *, kprime, crc_kind, offset_ms=0, ms_offset=0,
                    max_iter=8, early_term=1, pre_iter=0, kernel_final=False, count=None):
    """Drained columns of one block in ascending order: (base-graph column, Zc values).

    count is the iteration count the block stopped at, pre-iterations included, or None for
    its natural end.
    """
    keep = "last" if count is None else "all"
    _, soft = decode_block_soft(bg, zc, ch, active_rows, kprime=kprime, crc_kind=crc_kind,
                                offset_ms=offset_ms, ms_offset=ms_offset, max_iter=max_iter,
                                early_term=early_term, pre_iter=pre_iter, kernel_final=kernel_final,
                                keep=keep)
    return soft.columns(soft_mode, count)
