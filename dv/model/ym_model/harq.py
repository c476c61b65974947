# HARQ buffer layout, companding and combining

from dataclasses import dataclass

import numpy as np

from . import tables
from .ratematch import sat

EMPTY, VALID, UPDATING = 0, 1, 2
HEADER_BYTES = 2560
MAP_OFFSET = 64
MAP_BYTES = 16
CMP_LEVELS = np.array([0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 15, 19, 24, 31, 40], dtype=np.int16)


def cmp_encode(values):
    """5-bit code {sign, index}: largest level not above |x|."""
    values = np.asarray(values, dtype=np.int16)
    mag = np.abs(values)
    index = np.searchsorted(CMP_LEVELS, mag, side="right") - 1
    sign = (values < 0) & (index != 0)
    return (sign.astype(np.uint8) << 4) | index.astype(np.uint8)


def cmp_decode(codes):
    codes = np.asarray(codes, dtype=np.uint8)
    mag = CMP_LEVELS[codes & 0xF]
    return np.where(codes & 0x10, -mag, mag).astype(np.int16)


@dataclass
class Header:
    state: int = EMPTY
    ndi: int = 0
    bg2: int = 0
    compand: int = 0
    C: int = 0
    zc: int = 0
    A: int = 0

    def pack(self):
        raw = np.zeros(64, dtype=np.uint8)
        raw[0] = (self.state & 3) | (self.ndi & 1) << 2 | (self.bg2 & 1) << 3 | (self.compand & 1) << 4
        raw[1] = self.C & 0xFF
        raw[2:4] = np.frombuffer((self.zc & 0xFFFF).to_bytes(2, "little"), dtype=np.uint8)
        raw[4:7] = np.frombuffer((self.A & 0xFFFFFF).to_bytes(3, "little"), dtype=np.uint8)
        return raw

    @classmethod
    def unpack(cls, raw):
        raw = bytes(raw)
        return cls(state=raw[0] & 3, ndi=(raw[0] >> 2) & 1, bg2=(raw[0] >> 3) & 1,
                   compand=(raw[0] >> 4) & 1, C=raw[1],
                   zc=int.from_bytes(raw[2:4], "little"), A=int.from_bytes(raw[4:7], "little"))


def column_beats(zc, compand):
    return -(-5 * zc // 512) if compand else -(-zc // 64)


def column_addr(base, bg, zc, compand, r, col):
    width = column_beats(zc, compand) * 64
    stride = tables.N_COLS[bg] * width
    return base + HEADER_BYTES + r * stride + col * width


def pack_column(values, zc, compand):
    """Bytes of one stored column (8-bit values or 5-bit codes)."""
    width = column_beats(zc, compand) * 64
    if not compand:
        raw = np.zeros(width, dtype=np.uint8)
        raw[:zc] = np.asarray(values, dtype=np.int16).astype(np.int8).view(np.uint8)
        return raw
    codes = cmp_encode(values)
    bits = np.zeros(width * 8, dtype=np.uint8)
    for b in range(5):
        bits[np.arange(zc) * 5 + b] = (codes >> b) & 1
    return np.packbits(bits, bitorder="little")


def unpack_column(raw, zc, compand):
    raw = np.asarray(raw, dtype=np.uint8)
    if not compand:
        return raw[:zc].view(np.int8).astype(np.int16)
    bits = np.unpackbits(raw, bitorder="little")
    codes = np.zeros(zc, dtype=np.uint8)
    for b in range(5):
        codes |= bits[np.arange(zc) * 5 + b] << b
    return cmp_decode(codes)


def read_header(mem, base):
    return Header.unpack(mem.read(base, 64))


def read_map(mem, base, r):
    return int.from_bytes(bytes(mem.read(base + MAP_OFFSET + MAP_BYTES * r, MAP_BYTES)), "little")


def flush_decision(header, desc, p):
    """True when the stored buffer counts as empty for this transport block."""
    return (header.state != VALID or header.ndi != desc.ndi or desc.harq_flush
            or header.bg2 != desc.bg2 or header.zc != p.zc or header.C != p.C
            or header.A != p.A or header.compand != desc.compand)


def columns_of(bitmap):
    col, out = 0, []
    while bitmap:
        if bitmap & 1:
            out.append(col)
        bitmap >>= 1
        col += 1
    return out


class HarqTransfer:
    """Read-combine-write of one transport block on one HARQ buffer."""

    def __init__(self, mem, desc, p):
        self.mem = mem
        self.desc = desc
        self.p = p
        self.base = desc.harq_addr
        self.header = read_header(mem, self.base)
        self.flush = flush_decision(self.header, desc, p)
        self.new_maps = []

    def stored_map(self, r):
        return 0 if self.flush else read_map(self.mem, self.base, r)

    def combine(self, r, soft, rx_map):
        """Combined 8-bit values of every CB column (0 where neither)."""
        p, desc = self.p, self.desc
        ncols = tables.N_COLS[p.bg]
        combined = np.zeros((ncols, p.zc), dtype=np.int16)
        new = np.zeros(ncols * p.zc, dtype=np.int16)
        new[:p.Ncb] = soft
        new = new.reshape(ncols, p.zc)
        stored_map = self.stored_map(r)
        for col in range(ncols):
            stored = np.zeros(p.zc, dtype=np.int16)
            if stored_map >> col & 1:
                addr = column_addr(self.base, p.bg, p.zc, desc.compand, r, col)
                width = column_beats(p.zc, desc.compand) * 64
                stored = unpack_column(self.mem.read(addr, width), p.zc, desc.compand)
            combined[col] = sat(stored.astype(np.int32) + new[col])

        # Write back received columns
        for col in columns_of(rx_map):
            addr = column_addr(self.base, p.bg, p.zc, desc.compand, r, col)
            self.mem.write(addr, pack_column(combined[col], p.zc, desc.compand))
        self.new_maps.append(stored_map | rx_map)
        return combined, stored_map

    def finish(self):
        """Final header and maps of a transfer whose writes all succeeded."""
        p, desc = self.p, self.desc
        header = Header(state=VALID, ndi=desc.ndi, bg2=desc.bg2, compand=desc.compand,
                        C=p.C, zc=p.zc, A=p.A)
        self.mem.write(self.base, header.pack())
        self.mem.undefine(self.base + MAP_OFFSET, HEADER_BYTES - MAP_OFFSET)
        for r, bitmap in enumerate(self.new_maps):
            self.mem.write(self.base + MAP_OFFSET + MAP_BYTES * r, bitmap.to_bytes(MAP_BYTES, "little"))
        return header


def buffer_bytes(bg, zc, C, compand):
    """Bytes a HARQ buffer occupies for one transport-block shape."""
    return HEADER_BYTES + C * tables.N_COLS[bg] * column_beats(zc, compand) * 64
