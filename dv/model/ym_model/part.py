# Per-cell HARQ windows and the access check

from dataclasses import dataclass

from .harq import buffer_bytes

HARQ_CELLS = 8
CELL_SLOTS = 16
PAGE_BITS = 12
PAGE_MASK = (1 << 52) - 1
HI_MASK = (1 << 20) - 1
ADDR_MASK = (1 << 64) - 1

ERR_HARQ_ACC = 0x084
WIN_BASE = 0x200
WIN_STRIDE = 16
CTRL_BASE = 0x300
IRQ_HARQ_ACC = 8
CTRL_ENABLE = 0
COUNT_LSB = 8
COUNT_MASK = 0xFF << COUNT_LSB

# Register of a window by name, as offset within its 16-byte group
WINDOW_FIELDS = {"base_lo": 0x0, "base_hi": 0x4, "limit_lo": 0x8, "limit_hi": 0xC}

# Check outcomes and refusal causes, numbered as the testbench's cover points take them
CHECK_CAUSES = ("pass", "cell", "disabled", "bounds", "wrap", "pass_at_end")
REFUSE_CAUSES = ("none", "base_enabled", "limit_enabled", "base_count", "limit_count",
                 "enable_limit_below_base", "enable_overlap_enabled", "enable_overlap_count")


@dataclass
class Window:
    base: int = 0
    limit: int = 0
    enable: int = 0

    def size(self):
        return (self.limit - self.base + 1) << PAGE_BITS

    def overlaps(self, other):
        return self.base <= other.limit and other.base <= self.limit


def footprint(p, compand):
    """Bytes the check covers: the header and every column of every block."""
    return buffer_bytes(p.bg, p.zc, p.C, compand)


def register_name(addr):
    if addr == ERR_HARQ_ACC:
        return "ERR_HARQ_ACC"
    if CTRL_BASE <= addr < CTRL_BASE + 4 * CELL_SLOTS:
        return f"HARQ_CTRL({(addr - CTRL_BASE) // 4})"
    if WIN_BASE <= addr < WIN_BASE + WIN_STRIDE * CELL_SLOTS:
        field = {v: k for k, v in WINDOW_FIELDS.items()}[(addr - WIN_BASE) % WIN_STRIDE]
        return f"HARQ_{field.upper()}({(addr - WIN_BASE) // WIN_STRIDE})"
    return f"{addr:#05x}"


def window_addr(cell, field):
    if field == "ctrl":
        return CTRL_BASE + 4 * cell
    return WIN_BASE + WIN_STRIDE * cell + WINDOW_FIELDS[field]


class Partition:
    """Windows, enables and in-flight counts, with the write rules and the check."""

    def __init__(self, cells=HARQ_CELLS):
        self.cells = cells
        self.windows = [Window() for _ in range(cells)]
        self.windows[0] = Window(0, PAGE_MASK, 1)
        self.counts = [0] * cells

    def copy(self):
        other = Partition(self.cells)
        other.windows = [Window(w.base, w.limit, w.enable) for w in self.windows]
        other.counts = list(self.counts)
        return other

    def read(self, addr):
        if CTRL_BASE <= addr < CTRL_BASE + 4 * CELL_SLOTS and addr % 4 == 0:
            cell = (addr - CTRL_BASE) // 4
            if cell >= self.cells:
                return 0
            return self.windows[cell].enable | (self.counts[cell] & 0xFF) << COUNT_LSB
        if WIN_BASE <= addr < WIN_BASE + WIN_STRIDE * CELL_SLOTS and addr % 4 == 0:
            cell, field = (addr - WIN_BASE) // WIN_STRIDE, (addr - WIN_BASE) % WIN_STRIDE
            if cell >= self.cells:
                return 0
            window = self.windows[cell]
            page = window.base if field < 8 else window.limit
            return page & 0xFFFFFFFF if field % 8 == 0 else page >> 32 & HI_MASK
        raise ValueError(f"{addr:#x} is no window register")

    def write(self, addr, data, strb, count_known=None):
        """Apply one register write; return its refusal cause ("none" when taken).

        count_known(cell) returns the count as software can know it, or None when the
        outcome would depend on timing, which the case must avoid.
        """
        known = count_known or (lambda cell: self.counts[cell])
        merged_mask = sum(0xFF << 8 * b for b in range(4) if strb >> b & 1)
        if CTRL_BASE <= addr < CTRL_BASE + 4 * CELL_SLOTS:
            cell = (addr - CTRL_BASE) // 4
            if cell >= self.cells or not strb & 1:
                return "none"
            window = self.windows[cell]
            if not data & 1:
                window.enable = 0
                return "none"
            if window.enable:
                return "none"
            if window.limit < window.base:
                return "enable_limit_below_base"
            cause = "none"
            for other, peer in enumerate(self.windows):
                if other == cell or not window.overlaps(peer):
                    continue
                if peer.enable:
                    return "enable_overlap_enabled"
                count = known(other)
                if count is None:
                    raise ValueError(f"the enable of window {cell} depends on the timing of cell {other}'s count")
                if count:
                    cause = "enable_overlap_count"
            if cause == "none":
                window.enable = 1
            return cause

        cell, field = (addr - WIN_BASE) // WIN_STRIDE, (addr - WIN_BASE) % WIN_STRIDE
        if cell >= self.cells:
            return "none"
        window = self.windows[cell]
        kind = "base" if field < 8 else "limit"
        if window.enable:
            return f"{kind}_enabled"
        count = known(cell)
        if count is None:
            raise ValueError(f"the write of {register_name(addr)} depends on the timing of its count")
        if count:
            return f"{kind}_count"
        old = self.read(addr)
        value = (old & ~merged_mask | data & merged_mask) & 0xFFFFFFFF
        page = getattr(window, kind)
        if field % 8 == 0:
            page = page & ~0xFFFFFFFF | value
        else:
            page = page & 0xFFFFFFFF | (value & HI_MASK) << 32
        setattr(window, kind, page & PAGE_MASK)
        return "none"

    def check(self, cell, offset, nbytes):
        """(cause, absolute address); the cause is pass or pass_at_end when the job passes."""
        if cell >= self.cells:
            return "cell", None
        window = self.windows[cell]
        if not window.enable:
            return "disabled", None
        if offset + nbytes > 1 << 64:
            return "wrap", None
        if offset + nbytes > window.size():
            return "bounds", None
        absolute = ((window.base << PAGE_BITS) + offset) & ADDR_MASK
        return ("pass_at_end" if offset + nbytes == window.size() else "pass"), absolute


def passed(cause):
    return cause in ("pass", "pass_at_end")
