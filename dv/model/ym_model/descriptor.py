# Descriptor layout

from dataclasses import dataclass, fields

DESC_BYTES = 64

# Bit fields of byte 2
FLAG_BITS = ("bg2", "ndi", "harq_flush", "harq_en", "compand", "early_term", "offset_ms", "lbrm")


@dataclass
class Descriptor:
    tag: int = 0
    bg2: int = 0
    ndi: int = 0
    harq_flush: int = 0
    harq_en: int = 0
    compand: int = 0
    early_term: int = 1
    offset_ms: int = 0
    lbrm: int = 0
    qm: int = 2
    nl: int = 1
    rv: int = 0
    pre_iter: int = 0
    max_iter: int = 8
    ms_offset: int = 0
    llr_scale: int = 32
    tbs: int = 0
    g: int = 0
    tbs_lbrm: int = 0
    out_addr: int = 0
    harq_addr: int = 0
    cookie: int = 0
    deadline: int = 0
    budget_en: int = 0
    slot: int = 0
    min_iter: int = 0
    slot_blocks_after: int = 0
    soft_en: int = 0
    soft_mode: int = 0
    harq_cell: int = 0
    soft_addr: int = 0

    @property
    def bg(self):
        return 2 if self.bg2 else 1

    def pack(self):
        """Return the 64 bytes of the descriptor."""
        raw = bytearray(DESC_BYTES)
        raw[0:2] = (self.tag & 0xFFFF).to_bytes(2, "little")
        flags = 0
        for bit, name in enumerate(FLAG_BITS):
            flags |= (getattr(self, name) & 1) << bit
        raw[2] = flags
        raw[3] = (self.qm & 0xF) | ((self.nl & 0x7) << 4)
        raw[4] = (self.rv & 0x3) | ((self.pre_iter & 0x3) << 4)
        raw[5] = self.max_iter & 0x3F
        raw[6] = self.ms_offset & 0xF
        raw[7] = self.llr_scale & 0xFF
        raw[8:12] = (self.tbs & 0xFFFFFF).to_bytes(4, "little")
        raw[12:16] = (self.g & 0xFFFFFFFF).to_bytes(4, "little")
        raw[16:20] = (self.tbs_lbrm & 0xFFFFFFFF).to_bytes(4, "little")
        raw[20:24] = (self.deadline & 0xFFFFFFFF).to_bytes(4, "little")
        raw[24:32] = (self.out_addr & (2**64 - 1)).to_bytes(8, "little")
        raw[32:40] = (self.harq_addr & (2**64 - 1)).to_bytes(8, "little")
        raw[40:48] = (self.cookie & (2**64 - 1)).to_bytes(8, "little")
        raw[48] = (self.budget_en & 1) | ((self.slot & 0xF) << 4)
        raw[49] = self.min_iter & 0x3F
        raw[50:52] = (self.slot_blocks_after & 0xFFF).to_bytes(2, "little")
        raw[52] = (self.soft_en & 1) | ((self.soft_mode & 1) << 1)
        raw[53] = self.harq_cell & 0xF
        raw[56:64] = (self.soft_addr & (2**64 - 1)).to_bytes(8, "little")
        return bytes(raw)

    @classmethod
    def unpack(cls, raw):
        """Decode 64 bytes; reserved bytes are ignored."""
        assert len(raw) == DESC_BYTES
        desc = cls()
        desc.tag = int.from_bytes(raw[0:2], "little")
        for bit, name in enumerate(FLAG_BITS):
            setattr(desc, name, (raw[2] >> bit) & 1)
        desc.qm = raw[3] & 0xF
        desc.nl = (raw[3] >> 4) & 0x7
        desc.rv = raw[4] & 0x3
        desc.pre_iter = (raw[4] >> 4) & 0x3
        desc.max_iter = raw[5] & 0x3F
        desc.ms_offset = raw[6] & 0xF
        desc.llr_scale = raw[7]
        desc.tbs = int.from_bytes(raw[8:12], "little") & 0xFFFFFF
        desc.g = int.from_bytes(raw[12:16], "little")
        desc.tbs_lbrm = int.from_bytes(raw[16:20], "little")
        desc.out_addr = int.from_bytes(raw[24:32], "little")
        desc.harq_addr = int.from_bytes(raw[32:40], "little")
        desc.cookie = int.from_bytes(raw[40:48], "little")
        desc.deadline = int.from_bytes(raw[20:24], "little")
        desc.budget_en = raw[48] & 1
        desc.slot = (raw[48] >> 4) & 0xF
        desc.min_iter = raw[49] & 0x3F
        desc.slot_blocks_after = int.from_bytes(raw[50:52], "little") & 0xFFF
        desc.soft_en = raw[52] & 1
        desc.soft_mode = (raw[52] >> 1) & 1
        desc.harq_cell = raw[53] & 0xF
        desc.soft_addr = int.from_bytes(raw[56:64], "little")
        return desc

    def copy(self, **changes):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values.update(changes)
        return Descriptor(**values)
