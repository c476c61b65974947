# Transmit chain built on py3gpp

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

from . import tables
from .ratematch import rate_match

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def ldpc_encode(cbs, bg):
    """Coded blocks (N by C, fillers -1) from segmented blocks (K by C).

    py3gpp 0.6.0 derives the shift set of BG2 from K = 10 Zc with the Kb
    rule meant for B, so for Zc up to 64 it fails or picks another set. Those
    blocks are encoded with py3gpp's own row-by-row encoder on the set of Zc.
    """
    K = cbs.shape[0]
    zc = K // tables.INFO_COLS[bg]
    if bg == 1 or zc > 64:
        return nrLDPCEncode(cbs, bg)
    cbs = cbs.copy()
    filler = cbs[:, 0] == -1
    cbs[filler, :] = 0
    bm = _load_basegraph(tables.set_index(zc), bg)
    coded = np.zeros((tables.COLS[bg] * zc, cbs.shape[1]), dtype=np.int8)
    for i in range(cbs.shape[1]):
        coded[:, i] = _encode_thangaraj(bm, zc, cbs[:, i])
    coded[np.r_[filler, np.zeros(coded.shape[0] - K, dtype=bool)], :] = -1
    return coded[2 * zc:, :]


def encode_tb(info_bits, bg):
    """TB CRC, segmentation with block CRCs and LDPC encoding."""
    A = len(info_bits)
    kind = "24A" if A > 3824 else "16"
    tb = nrCRCEncode(np.asarray(info_bits, dtype=int), kind)[:, 0]
    cbs = nrCodeBlockSegmentLDPC(tb, bg)
    return cbs, ldpc_encode(cbs, bg)


def rate_match_tb(coded, p, desc):
    """G bits of the transport block for the descriptor's rv, Qm, Nl, Ncb."""
    if desc.nl == 1 and p.Ncb == p.N:
        return nrRateMatchLDPC(coded, p.G, desc.rv, MODULATION[desc.qm], 1).astype(np.int8)
    return np.concatenate([rate_match(coded[:, r], p, p.E(r), desc.qm) for r in range(p.C)]).astype(np.int8)
