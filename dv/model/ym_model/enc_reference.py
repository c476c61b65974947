# Encode chain built on py3gpp

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC

from .transmit import MODULATION, ldpc_encode

K0_N = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def rate_match_sizes(G, C, qm, nl):
    """E of every block from G, as TS 38.212 5.4.2.1 splits it."""
    step = qm * nl
    gp = G // step
    return [step * (gp // C) if r < C - gp % C else step * -(-gp // C) for r in range(C)]


def coded_blocks(payload_bits, bg):
    """TB CRC, segmentation and LDPC encoding: circular buffers (N by C, fillers -1)."""
    A = len(payload_bits)
    tb = nrCRCEncode(np.asarray(payload_bits, dtype=int), "24A" if A > 3824 else "16")[:, 0]
    cbs = nrCodeBlockSegmentLDPC(tb, bg)
    return cbs, ldpc_encode(cbs, bg)


def reference_bits(payload_bits, bg, G, qm, nl, rv, ncb=None):
    """G bits of the transport block from py3gpp alone.

    nrRateMatchLDPC takes neither Nl above 1 nor a limited buffer, so those jobs go
    through its per-block _rateMatch with E and k0 of TS 38.212 and the buffer cut to
    Ncb, because _rateMatch repeats the whole buffer it is given.
    """
    _, coded = coded_blocks(payload_bits, bg)
    N, C = coded.shape
    ncb = N if ncb is None else ncb
    if nl == 1 and ncb == N:
        return nrRateMatchLDPC(coded, G, rv, MODULATION[qm], 1).astype(np.uint8)
    zc = N // (66 if bg == 1 else 50)
    k0 = (K0_N[bg][rv] * ncb // N) * zc
    parts = [_rateMatch(coded[:ncb, r], E, k0, ncb, qm) for r, E in enumerate(rate_match_sizes(G, C, qm, nl))]
    return np.concatenate(parts).astype(np.uint8)
