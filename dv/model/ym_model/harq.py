# HARQ buffer layout, companding and combining

from dataclasses import dataclass

import numpy as np

from . import tables
from .ratematch import sat

EMPTY, VALID, UPDATING = 0, 1, 2
BEAT = 64
MAX_BURST = 16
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
    reserved: int = 0

    def pack(self):
        raw = np.zeros(64, dtype=np.uint8)
        raw[0] = ((self.state & 3) | (self.ndi & 1) << 2 | (self.bg2 & 1) << 3 | (self.compand & 1) << 4
                  | (self.reserved & 7) << 5)
        raw[1] = self.C & 0xFF
        raw[2:4] = np.frombuffer((self.zc & 0xFFFF).to_bytes(2, "little"), dtype=np.uint8)
        raw[4:7] = np.frombuffer((self.A & 0xFFFFFF).to_bytes(3, "little"), dtype=np.uint8)
        return raw

    @classmethod
    def unpack(cls, raw):
        raw = bytes(raw)
        return cls(state=raw[0] & 3, ndi=(raw[0] >> 2) & 1, bg2=(raw[0] >> 3) & 1,
                   compand=(raw[0] >> 4) & 1, reserved=raw[0] >> 5, C=raw[1],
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
    return (header.state != VALID or header.reserved or header.ndi != desc.ndi or desc.harq_flush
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


def bursts(addr, beats):
    """Cut a run of beats at every 16-beat (1 KB) address boundary and at its end."""
    out = []
    while beats > 0:
        count = min(beats, MAX_BURST - (addr // BEAT) % MAX_BURST)
        out.append((addr, count))
        addr += count * BEAT
        beats -= count
    return out


def runs_of(bitmap):
    """(first column, column count) of every maximal run of set bits."""
    out, col = [], 0
    while bitmap >> col:
        if bitmap >> col & 1:
            start = col
            while bitmap >> col & 1:
                col += 1
            out.append((start, col - start))
        else:
            col += 1
    return out


class BusCounter:
    """Burst numbering of one AXI port, from 1 since the last reset of the memory models."""

    def __init__(self, name):
        self.name = name
        self.reads = 0
        self.writes = 0
        self.read_errors = set()
        self.write_errors = set()
        self.trace = []

    def read(self, addr, beats, what):
        """Number the read bursts of a run; return (addr, beats, error) per burst."""
        out = []
        for start, count in bursts(addr, beats):
            self.reads += 1
            err = self.reads in self.read_errors
            self.trace.append(("read", self.reads, start, count, what, err))
            out.append((start, count, err))
        return out

    def write(self, addr, beats, what):
        out = []
        for start, count in bursts(addr, beats):
            self.writes += 1
            err = self.writes in self.write_errors
            self.trace.append(("write", self.writes, start, count, what, err))
            out.append((start, count, err))
        return out


class HarqTransfer:
    """Read-combine-write of one transport block on one HARQ buffer.

    The transactions follow the numbered steps of the specification, so error
    responses of the memory model can be placed on a given burst.
    """

    def __init__(self, mem, desc, p, bus=None):
        self.mem = mem
        self.desc = desc
        self.p = p
        self.bus = bus if bus is not None else BusCounter("harq")
        self.base = desc.harq_addr
        self.error = False
        self.write_failed = False
        self.writes_skipped = False
        self.first_write = None

        # Step 1, header read
        beats = 1 + -(-p.C // 4)
        header_err = any(err for _, _, err in self.bus.read(self.base, beats, "header"))
        self.header = read_header(mem, self.base)
        self.flush = header_err or flush_decision(self.header, desc, p)
        self.error |= header_err
        self.new_maps = []

        # Step 2, header UPDATING; on an error response nothing further is written
        self.first_write = self.bus.writes + 1
        updating = Header(state=UPDATING, ndi=desc.ndi, bg2=desc.bg2, compand=desc.compand,
                          C=p.C, zc=p.zc, A=p.A)
        (_, _, err), = self.bus.write(self.base, 1, "header updating")
        if err:
            self.error = True
            self.writes_skipped = True
        else:
            self.mem.write(self.base, updating.pack())

    def stored_map(self, r):
        """Stored map of block r, masked to the graph's columns."""
        if self.flush:
            return 0
        return read_map(self.mem, self.base, r) & ((1 << tables.N_COLS[self.p.bg]) - 1)

    def _write_run(self, addr, raw, what):
        """Write a run burst by burst; a burst with an error response leaves memory unchanged."""
        for start, count, err in self.bus.write(addr, len(raw) // BEAT, what):
            if err:
                self.error = True
                self.write_failed = True
                continue
            offset = start - addr
            self.mem.write(start, raw[offset:offset + count * BEAT])

    def combine(self, r, soft, rx_map):
        """Combined 8-bit values of every CB column (0 where neither)."""
        p, desc = self.p, self.desc
        ncols = tables.N_COLS[p.bg]
        combined = np.zeros((ncols, p.zc), dtype=np.int16)
        new = np.zeros(ncols * p.zc, dtype=np.int16)
        new[:p.Ncb] = soft
        new = new.reshape(ncols, p.zc)
        stored_map = self.stored_map(r)
        width = column_beats(p.zc, desc.compand) * BEAT

        # Step 3, stored runs; every beat of a burst with an error response counts as 0
        for first, count in runs_of(stored_map):
            addr = column_addr(self.base, p.bg, p.zc, desc.compand, r, first)
            raw = self.mem.read(addr, count * width)
            for start, beats, err in self.bus.read(addr, count * width // BEAT, f"stored block {r}"):
                if err:
                    self.error = True
                    raw[start - addr:start - addr + beats * BEAT] = 0
            for k in range(count):
                stored = unpack_column(raw[k * width:(k + 1) * width], p.zc, desc.compand)
                combined[first + k] = stored
        for col in range(ncols):
            combined[col] = sat(combined[col].astype(np.int32) + new[col])

        # Step 4, received runs written back
        if not self.writes_skipped:
            for first, count in runs_of(rx_map):
                addr = column_addr(self.base, p.bg, p.zc, desc.compand, r, first)
                raw = np.concatenate([pack_column(combined[first + k], p.zc, desc.compand)
                                      for k in range(count)])
                self._write_run(addr, raw, f"data block {r}")
        self.new_maps.append(stored_map | rx_map)
        return combined, stored_map

    def finish(self):
        """Steps 5 and 6: the maps once every data write had an OKAY response, then beat 0 as VALID."""
        p, desc = self.p, self.desc
        if self.writes_skipped or self.write_failed:
            return None

        # Step 5, map beats 1 to ceil(C / 4) as one run
        beats = -(-p.C // 4)
        raw = np.zeros(beats * BEAT, dtype=np.uint8)
        for r, bitmap in enumerate(self.new_maps):
            raw[MAP_BYTES * r:MAP_BYTES * (r + 1)] = np.frombuffer(
                bitmap.to_bytes(MAP_BYTES, "little"), dtype=np.uint8)
        self._write_run(self.base + MAP_OFFSET, raw, "header maps")

        # Map slots of blocks at or above C in the last map beat are not compared
        self.mem.undefine(self.base + MAP_OFFSET + MAP_BYTES * p.C, beats * BEAT - MAP_BYTES * p.C)
        if self.write_failed:
            return None

        # Step 6, beat 0 alone
        header = Header(state=VALID, ndi=desc.ndi, bg2=desc.bg2, compand=desc.compand,
                        C=p.C, zc=p.zc, A=p.A)
        (_, _, err), = self.bus.write(self.base, 1, "header valid")
        if err:
            self.error = True
            return None
        self.mem.write(self.base, header.pack())
        return header

    @property
    def writes(self):
        """Numbers of the write bursts of this transfer."""
        return list(range(self.first_write, self.bus.writes + 1))


def buffer_bytes(bg, zc, C, compand):
    """Bytes a HARQ buffer occupies for one transport-block shape."""
    return HEADER_BYTES + C * tables.N_COLS[bg] * column_beats(zc, compand) * 64
