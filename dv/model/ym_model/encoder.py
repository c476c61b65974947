# Downlink encoder

from dataclasses import dataclass, field, fields

import numpy as np

from . import crc, tables
from .derive import derive
from .descriptor import Descriptor
from .harq import BusCounter
from .memory import BEAT
from .ratematch import interleave, positions

DESC_BYTES = 64
CMPL_BYTES = 64
BEAT_BITS = 8 * BEAT
FLAG_DESC_ERR, FLAG_READ_ERR, FLAG_OUT_ERR = 0, 1, 3
TB_CRC_LIMIT = 3824


@dataclass
class EncDescriptor:
    tag: int = 0
    bg2: int = 0
    lbrm: int = 0
    qm: int = 2
    nl: int = 1
    rv: int = 0
    tbs: int = 0
    g: int = 0
    tbs_lbrm: int = 0
    out_addr: int = 0
    tb_addr: int = 0
    cookie: int = 0

    @property
    def bg(self):
        return 2 if self.bg2 else 1

    def pack(self):
        raw = bytearray(DESC_BYTES)
        raw[0:2] = (self.tag & 0xFFFF).to_bytes(2, "little")
        raw[2] = (self.bg2 & 1) | (self.lbrm & 1) << 7
        raw[3] = (self.qm & 0xF) | (self.nl & 0x7) << 4
        raw[4] = self.rv & 0x3
        raw[8:12] = (self.tbs & 0xFFFFFF).to_bytes(4, "little")
        raw[12:16] = (self.g & 0xFFFFFFFF).to_bytes(4, "little")
        raw[16:20] = (self.tbs_lbrm & 0xFFFFFFFF).to_bytes(4, "little")
        raw[24:32] = (self.out_addr & (2**64 - 1)).to_bytes(8, "little")
        raw[32:40] = (self.tb_addr & (2**64 - 1)).to_bytes(8, "little")
        raw[40:48] = (self.cookie & (2**64 - 1)).to_bytes(8, "little")
        return bytes(raw)

    @classmethod
    def unpack(cls, raw):
        """Fields of 64 bytes; every other bit is reserved and ignored."""
        assert len(raw) == DESC_BYTES
        return cls(
            tag=int.from_bytes(raw[0:2], "little"),
            bg2=raw[2] & 1,
            lbrm=raw[2] >> 7 & 1,
            qm=raw[3] & 0xF,
            nl=raw[3] >> 4 & 0x7,
            rv=raw[4] & 0x3,
            tbs=int.from_bytes(raw[8:11], "little"),
            g=int.from_bytes(raw[12:16], "little"),
            tbs_lbrm=int.from_bytes(raw[16:20], "little"),
            out_addr=int.from_bytes(raw[24:32], "little"),
            tb_addr=int.from_bytes(raw[32:40], "little"),
            cookie=int.from_bytes(raw[40:48], "little"),
        )

    def copy(self, **changes):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values.update(changes)
        return EncDescriptor(**values)

    def decode_view(self):
        """The job as the derivation sees it, with the decode-only fields legal and off."""
        return Descriptor(tag=self.tag, bg2=self.bg2, lbrm=self.lbrm, qm=self.qm, nl=self.nl, rv=self.rv,
                          tbs=self.tbs, g=self.g, tbs_lbrm=self.tbs_lbrm, out_addr=self.out_addr,
                          harq_addr=self.tb_addr, cookie=self.cookie, harq_en=0, compand=0,
                          max_iter=1, pre_iter=0, budget_en=0, soft_en=0)


def derive_encode(desc, z_max=tables.ZC_LIMIT):
    """Decode derivation and checks, then the two encode checks."""
    p = derive(desc.decode_view(), z_max, True)
    if desc.tb_addr % 64:
        p.errors.append("tb_addr")

    # A byte-aligned splitter needs every block to start on a byte
    if p.C > 1 and p.Kp % 8:
        p.errors.append("kprime_byte")
    return p


# Transport block to code blocks
def tb_crc_kind(A):
    return "24A" if A > TB_CRC_LIMIT else "16"


def attach_tb_crc(payload_bits):
    return crc.attach(payload_bits, tb_crc_kind(len(payload_bits)))


def segment(tb_bits, p):
    """Information bits of every block (C by K), CRC24B when C > 1, fillers 0."""
    tb_bits = np.asarray(tb_bits, dtype=np.uint8)
    assert len(tb_bits) == p.B
    blocks = np.zeros((p.C, p.K), dtype=np.uint8)
    if p.C == 1:
        blocks[0, :p.B] = tb_bits
        return blocks
    take = p.Kp - 24
    for r in range(p.C):
        blocks[r, :p.Kp] = crc.attach(tb_bits[r * take:(r + 1) * take], "24B")
    return blocks


# LDPC encoding
def _rotate(columns, shift):
    """P^shift applied to Zc-bit columns: lane l takes lane (l + shift) mod Zc."""
    return np.roll(columns, -int(shift), axis=-1)


def _row_sum(word, row, skip=()):
    total = np.zeros_like(word[:, 0])
    for col, shift in enumerate(row):
        if shift >= 0 and col not in skip:
            total ^= _rotate(word[:, col], shift)
    return total


def encode_blocks(info, bg, zc):
    """Codewords (C by COLS Zc, punctured columns included) from info bits (C by K)."""
    H = tables.shifts(bg, zc)
    kb = tables.INFO_COLS[bg]
    core = list(range(kb, kb + tables.CORE_ROWS))
    info = np.asarray(info, dtype=np.uint8)
    word = np.zeros((info.shape[0], tables.COLS[bg], zc), dtype=np.uint8)
    word[:, :kb] = info.reshape(info.shape[0], kb, zc)

    # Sum core rows over information columns
    sums = [_row_sum(word, H[r], skip=core) for r in range(tables.CORE_ROWS)]
    total = np.bitwise_xor.reduce(sums)

    # The core block is double diagonal: summed over its rows, one circulant of the first
    # parity column is left and every other parity column cancels
    for col in core:
        values, counts = np.unique(H[:tables.CORE_ROWS, col][H[:tables.CORE_ROWS, col] >= 0], return_counts=True)
        odd = values[counts % 2 == 1]
        if col == core[0]:
            assert len(odd) == 1, f"BG{bg} Zc {zc}: first parity column has shifts {odd}"
            word[:, col] = _rotate(total, -odd[0])
        else:
            assert len(odd) == 0, f"BG{bg} Zc {zc}: parity column {col} does not cancel"

    # Solve remaining core parity row by row
    known = {core[0]}
    while len(known) < len(core):
        for r in range(tables.CORE_ROWS):
            unknown = [c for c in core if H[r, c] >= 0 and c not in known]
            if len(unknown) == 1:
                col = unknown[0]
                rest = _row_sum(word, H[r], skip=[c for c in core if c not in known])
                word[:, col] = _rotate(rest, -H[r, col])
                known.add(col)
                break
        else:
            raise AssertionError(f"BG{bg} Zc {zc}: core parity cannot be solved row by row")
    for r in range(tables.CORE_ROWS):
        assert not _row_sum(word, H[r]).any(), f"BG{bg} Zc {zc}: core row {r} does not check"

    # Solve extension parity
    for r in range(tables.CORE_ROWS, tables.ROWS[bg]):
        col = tables.ext_column(bg, r)
        word[:, col] = _rotate(_row_sum(word, H[r], skip=[col]), -H[r, col])
    return word.reshape(info.shape[0], -1)


def syndrome_ok(codeword, bg, zc):
    """Every check row of the full codeword sums to zero."""
    H = tables.shifts(bg, zc)
    word = np.asarray(codeword, dtype=np.uint8).reshape(1, tables.COLS[bg], zc)
    return all(not _row_sum(word, H[r]).any() for r in range(tables.ROWS[bg]))


# Rate matching and concatenation
def rate_match_block(circular, p, E, qm):
    """E bits of one block from its circular buffer, in transmission order."""
    return interleave(np.asarray(circular)[positions(p, E)], qm)


def encode_tb(payload_bits, p, qm):
    """Every stage of a transport block: (TB with CRC, info blocks, codewords, G bits)."""
    tb_bits = attach_tb_crc(payload_bits)
    info = segment(tb_bits, p)
    words = encode_blocks(info, p.bg, p.zc)
    circular = words[:, 2 * p.zc:]
    bits = np.concatenate([rate_match_block(circular[r], p, p.E(r), qm) for r in range(p.C)])
    return tb_bits, info, words, bits.astype(np.uint8)


# Output run
def run_beats(G):
    return -(-G // BEAT_BITS)


def last_beat_bytes(G):
    """Strobed bytes of the last beat of a run."""
    rest = G % BEAT_BITS
    return -(-rest // 8) if rest else BEAT


def run_bytes(bits):
    """Bit n at bit 7 - n mod 8 of byte n / 8, unused bits of the last byte 0."""
    return np.packbits(np.asarray(bits, dtype=np.uint8))


def payload_bits(data, A):
    """The A bits of a payload, bit a0 the most significant bit of byte 0."""
    return np.unpackbits(np.asarray(data, dtype=np.uint8))[:A]


# Completion entry
def completion_entry(desc, flags, C):
    raw = bytearray(CMPL_BYTES)
    raw[0:2] = (desc.tag & 0xFFFF).to_bytes(2, "little")
    raw[2] = flags
    if not flags >> FLAG_DESC_ERR & 1:
        raw[4:6] = (C & 0xFFFF).to_bytes(2, "little")
    raw[8:16] = (desc.cookie & (2**64 - 1)).to_bytes(8, "little")
    return bytes(raw)


@dataclass
class EncOutcome:
    desc: EncDescriptor
    params: object
    flags: int = 0
    payload: np.ndarray = None          # A / 8 bytes as read, failed bursts zeroed
    bits: np.ndarray = None             # G bits in transmission order
    out_bytes: np.ndarray = None        # ceil(G / 8) bytes of the run
    payload_bursts: list = field(default_factory=list)
    out_bursts: list = field(default_factory=list)
    completion: bytes = b""
    cmpl_write_err: bool = False

    @property
    def desc_err(self):
        return bool(self.flags >> FLAG_DESC_ERR & 1)

    @property
    def read_err(self):
        return bool(self.flags >> FLAG_READ_ERR & 1)

    @property
    def out_err(self):
        return bool(self.flags >> FLAG_OUT_ERR & 1)

    @property
    def blocks(self):
        return 0 if self.desc_err else self.params.C


class Encoder:
    """Encode descriptors in, output runs and completion entries out, with burst numbering per ID."""

    def __init__(self, z_max=tables.ZC_LIMIT):
        self.z_max = z_max
        self.payload_bus = BusCounter("payload")
        self.out_bus = BusCounter("enc_out")
        self.cmpl_bus = BusCounter("enc_cmpl")

    def run(self, desc, host, cmpl_addr=None):
        """One job; host is the memory holding its payload."""
        p = derive_encode(desc, self.z_max)
        job = EncOutcome(desc=desc, params=p)
        if not p.legal:
            job.flags = 1 << FLAG_DESC_ERR
            job.completion = completion_entry(desc, job.flags, 0)
            self._completion_write(job, cmpl_addr)
            return job

        # Read payload, failed bursts as zero
        length = p.A // 8
        data = host.read(desc.tb_addr, length)
        job.payload_bursts = self.payload_bus.read(desc.tb_addr, run_beats(p.A), "payload")
        for addr, beats, err in job.payload_bursts:
            if err:
                start = addr - desc.tb_addr
                data[start:start + beats * BEAT] = 0
                job.flags |= 1 << FLAG_READ_ERR
        job.payload = data

        # Encode and write the run
        _, _, _, job.bits = encode_tb(payload_bits(data, p.A), p, desc.qm)
        job.out_bytes = run_bytes(job.bits)
        job.out_bursts = self.out_bus.write(desc.out_addr, run_beats(p.G), "enc_out")
        if any(err for _, _, err in job.out_bursts):
            job.flags |= 1 << FLAG_OUT_ERR
        job.completion = completion_entry(desc, job.flags, p.C)
        self._completion_write(job, cmpl_addr)
        return job

    def _completion_write(self, job, cmpl_addr):
        if cmpl_addr is not None:
            (_, _, err), = self.cmpl_bus.write(cmpl_addr, 1, "enc_cmpl")
            job.cmpl_write_err = err


@dataclass
class EncRegisters:
    """Encode ring indices, status bits, interrupt causes and counters."""

    desc_size: int = 1
    cmpl_size: int = 1
    desc_cons: int = 0
    cmpl_prod: int = 0
    ring_halted: bool = False
    cmpl_write_err: bool = False
    irq_cmpl: bool = False
    irq_ring_halt: bool = False
    irq_cmpl_write_err: bool = False
    err_desc: int = 0
    err_read: int = 0
    err_write: int = 0
    perf_blocks: int = 0

    def fetch(self):
        self.desc_cons = (self.desc_cons + 1) % self.desc_size

    def halt(self):
        self.ring_halted = True
        self.irq_ring_halt = True

    def blocks_encoded(self, count):
        self.perf_blocks = (self.perf_blocks + count) & 0xFFFFFFFF

    def complete(self, outcome):
        """ENC_CMPL_PROD passes the completion of one job."""
        self.cmpl_prod = (self.cmpl_prod + 1) % self.cmpl_size
        self.irq_cmpl = True
        self.err_desc += int(outcome.desc_err)
        self.err_read += int(outcome.read_err)
        self.err_write += int(outcome.out_err) + int(outcome.cmpl_write_err)
        if outcome.cmpl_write_err:
            self.cmpl_write_err = True
            self.irq_cmpl_write_err = True

    def soft_reset(self):
        """Ring indices and the two status bits clear; counters and causes stay."""
        self.desc_cons = 0
        self.cmpl_prod = 0
        self.ring_halted = False
        self.cmpl_write_err = False
