# Transaction-level model of the subsystem

from dataclasses import dataclass, field

import numpy as np

from . import crc, tables
from .decoder import BlockDecoder
from .derive import derive
from .harq import BusCounter, HarqTransfer
from .memory import ByteMemory
from .ratematch import rate_recover, scale_llrs
from .soft import BlockSoft, job_soft_bytes

CH_MAX = 31
CMPL_BYTES = 256
(FLAG_DESC_ERR, FLAG_LEN_ERR, FLAG_HARQ_ERR, FLAG_OUT_ERR, FLAG_TB_CRC_OK, FLAG_ALL_CB_OK, FLAG_DEADLINE_MISS,
 FLAG_SOFT_ERR) = range(8)
END_TIME_BYTE = 16
STOP_BYTE = 224
HARQ_ACC_BYTE = 6


@dataclass
class BlockOutcome:
    crc_ok: bool
    iters: int
    E: int
    kernel_final: bool
    rx_map: int
    stored_map: int
    active_ext: list
    bits: np.ndarray
    history: list = field(default_factory=list)
    verdicts: list = field(default_factory=list)
    pre_run: int = 0
    full_iters: int = 0
    soft: BlockSoft = None


@dataclass
class JobOutcome:
    desc: object
    params: object
    flags: int = 0
    blocks: list = field(default_factory=list)
    out_bytes: bytes = b""
    tb_crc_ok: bool = False
    harq_flushed: bool = False
    completion: bytes = b""
    out_bursts: list = field(default_factory=list)
    harq_writes: list = field(default_factory=list)
    cmpl_write_err: bool = False
    soft_bytes: bytes = b""
    soft_bursts: list = field(default_factory=list)
    access_err: bool = False

    @property
    def desc_err(self):
        return bool(self.flags >> FLAG_DESC_ERR & 1)

    @property
    def len_err(self):
        return bool(self.flags >> FLAG_LEN_ERR & 1)

    @property
    def harq_err(self):
        return bool(self.flags >> FLAG_HARQ_ERR & 1)

    @property
    def out_err(self):
        return bool(self.flags >> FLAG_OUT_ERR & 1)

    @property
    def soft_err(self):
        return bool(self.flags >> FLAG_SOFT_ERR & 1)

    @property
    def soft_export(self):
        """Legal soft_en job: its soft values are written and its blocks count in PERF_SOFT_BLOCKS."""
        return bool(self.desc.soft_en) and not self.desc_err


def channel_values(p, combined):
    """6-bit channel LLRs per base-graph column: fillers +31, punctured 0."""
    ch = np.zeros((tables.COLS[p.bg], p.zc), dtype=np.int32)
    flat = np.clip(combined.astype(np.int32), -CH_MAX, CH_MAX).ravel()
    flat[p.filler_lo:p.filler_hi] = CH_MAX
    ch[2:] = flat.reshape(-1, p.zc)
    return ch


def active_rows(bg, bitmap):
    return [r for r in range(tables.CORE_ROWS, tables.ROWS[bg])
            if bitmap >> tables.ext_cb_column(bg, r) & 1]


def completion_entry(desc, flags, blocks, end_time=0, stops=()):
    """256-byte entry; blocks need crc_ok and iters, stops lists the budget-stopped blocks."""
    raw = bytearray(CMPL_BYTES)
    raw[0:2] = (desc.tag & 0xFFFF).to_bytes(2, "little")
    raw[2] = flags
    raw[3] = len(blocks) & 0xFF
    raw[4:6] = (sum(b.iters for b in blocks) & 0xFFFF).to_bytes(2, "little")
    raw[8:16] = (desc.cookie & (2**64 - 1)).to_bytes(8, "little")
    raw[END_TIME_BYTE:END_TIME_BYTE + 4] = (end_time & 0xFFFFFFFF).to_bytes(4, "little")
    for r, block in enumerate(blocks):
        raw[64 + r] = (int(block.crc_ok) << 7) | (block.iters & 0x7F)
    for r in stops:
        raw[STOP_BYTE + r // 8] |= 1 << (r % 8)
    return bytes(raw)


def transport_bits(p, block_bits):
    """The A + L bits of the transport block from the decoded bits of its blocks."""
    if p.C == 1:
        return block_bits[0][:p.A + p.L]
    return np.concatenate([bits[:p.Kp - 24] for bits in block_bits])


class Subsystem:
    """Descriptors and packets in, output bytes, completions and HARQ image out."""

    def __init__(self, z_max=tables.ZC_LIMIT, compand_build=True, harq_mem=None, order_source="auto"):
        self.z_max = z_max
        self.compand_build = compand_build
        self.harq = harq_mem if harq_mem is not None else ByteMemory()
        self.order_source = order_source
        self.harq_bus = BusCounter("harq")
        self.host_bus = BusCounter("host")
        self.soft_bus = BusCounter("soft")

    def run(self, desc, packet_llrs, cmpl_addr=None, access_err=False):
        """Process one job; packet_llrs are every LLR of its packet's beats.

        With cmpl_addr the host write bursts (output, then the completion) and the
        soft-output bursts are numbered, so an error response of the memory model can be
        placed on one. Soft bursts are counted apart because the arbiter interleaves them
        with the output bursts in an order that the specification leaves free. A job that
        failed its HARQ window check (access_err) is dropped like an illegal descriptor.
        """
        p = derive(desc, self.z_max, self.compand_build)
        job = JobOutcome(desc=desc, params=p)
        if not p.legal:
            job.flags = 1 << FLAG_DESC_ERR
            job.completion = completion_entry(desc, job.flags, [])
            self._completion_write(job, cmpl_addr)
            return job
        if access_err:
            job.access_err = True
            raw = bytearray(completion_entry(desc, 0, []))
            raw[HARQ_ACC_BYTE] |= 1
            job.completion = bytes(raw)
            self._completion_write(job, cmpl_addr)
            return job

        # Stream intake
        packet_llrs = np.asarray(packet_llrs, dtype=np.int64)
        beats = len(packet_llrs) // 64
        if beats != -(-p.G // 64):
            job.flags |= 1 << FLAG_LEN_ERR
        llrs = np.zeros(p.G, dtype=np.int64)
        used = min(p.G, len(packet_llrs))
        llrs[:used] = packet_llrs[:used]
        scaled = scale_llrs(llrs, desc.llr_scale)

        # Code blocks
        transfer = HarqTransfer(self.harq, desc, p, self.harq_bus) if desc.harq_en else None
        job.harq_flushed = bool(transfer.flush) if transfer else False
        decoder = BlockDecoder(p.bg, p.zc, p.Kp, p.crc_kind, desc.offset_ms, desc.ms_offset,
                               self.order_source)
        # A soft_en block keeps the state after its last iteration, or after every
        # iteration when the budget can stop it at any count
        keep = "none"
        if desc.soft_en:
            keep = "all" if desc.budget_en else "last"
        offset = 0
        for r in range(p.C):
            E = p.E(r)
            soft, rx_map = rate_recover(p, scaled[offset:offset + E], desc.qm)
            offset += E
            if transfer:
                combined, stored_map = transfer.combine(r, soft, rx_map)
            else:
                stored_map = 0
                combined = np.zeros(tables.N_COLS[p.bg] * p.zc, dtype=np.int16)
                combined[:p.Ncb] = soft
            ch = channel_values(p, combined)
            active = active_rows(p.bg, stored_map | rx_map)
            final = p.kernel_final(r)
            result = decoder.decode(ch, active, desc.early_term, desc.max_iter, desc.pre_iter, final, keep)
            export = BlockSoft(p.bg, p.zc, ch, active, result.iters, result.states) if desc.soft_en else None
            job.blocks.append(BlockOutcome(result.crc_ok, result.iters, E, final, rx_map,
                                           stored_map, active, result.bits, result.history,
                                           result.verdicts, result.pre_run, result.full_iters, export))
        if transfer:
            transfer.finish()
            job.harq_writes = transfer.writes
            if transfer.error:
                job.flags |= 1 << FLAG_HARQ_ERR

        # Transport-block assembly
        tb_bits = transport_bits(p, [b.bits for b in job.blocks])
        job.tb_crc_ok = crc.check(tb_bits, "24A" if p.tb_crc24 else "16")
        job.out_bytes = np.packbits(tb_bits[:p.A]).tobytes()
        if job.tb_crc_ok:
            job.flags |= 1 << FLAG_TB_CRC_OK
        if all(b.crc_ok for b in job.blocks):
            job.flags |= 1 << FLAG_ALL_CB_OK

        # Soft output of every block at its natural end
        if desc.soft_en:
            job.soft_bytes = job_soft_bytes(p, desc, [b.soft for b in job.blocks]).tobytes()

        # Output and soft bursts, then the completion
        if cmpl_addr is not None:
            beats = -(-len(job.out_bytes) // 64)
            job.out_bursts = self.host_bus.write(desc.out_addr, beats, "output")
            if any(err for _, _, err in job.out_bursts):
                job.flags |= 1 << FLAG_OUT_ERR
            if desc.soft_en:
                job.soft_bursts = self.soft_bus.write(desc.soft_addr, -(-p.G // 64), "soft")
                if any(err for _, _, err in job.soft_bursts):
                    job.flags |= 1 << FLAG_SOFT_ERR
        job.completion = completion_entry(desc, job.flags, job.blocks)
        self._completion_write(job, cmpl_addr)
        return job

    def _completion_write(self, job, cmpl_addr):
        if cmpl_addr is not None:
            (_, _, err), = self.host_bus.write(cmpl_addr, CMPL_BYTES // 64, "completion")
            job.cmpl_write_err = err
