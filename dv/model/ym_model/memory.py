# Sparse byte memory in 64-byte beats

import numpy as np

BEAT = 64


class ByteMemory:
    """Beats keyed by address, each with the bytes the model has defined."""

    def __init__(self):
        self.data = {}
        self.defined = {}

    def _beat(self, base):
        if base not in self.data:
            self.data[base] = np.zeros(BEAT, dtype=np.uint8)
            self.defined[base] = np.zeros(BEAT, dtype=bool)
        return self.data[base], self.defined[base]

    def write(self, addr, values):
        values = np.frombuffer(bytes(values), dtype=np.uint8) if not isinstance(values, np.ndarray) else values.astype(np.uint8)
        offset = 0
        while offset < len(values):
            base = (addr + offset) & ~(BEAT - 1)
            start = (addr + offset) - base
            count = min(BEAT - start, len(values) - offset)
            data, defined = self._beat(base)
            data[start:start + count] = values[offset:offset + count]
            defined[start:start + count] = True
            offset += count

    def undefine(self, addr, length):
        offset = 0
        while offset < length:
            base = (addr + offset) & ~(BEAT - 1)
            start = (addr + offset) - base
            count = min(BEAT - start, length - offset)
            if base in self.defined:
                self.defined[base][start:start + count] = False
            offset += count

    def read(self, addr, length):
        out = np.zeros(length, dtype=np.uint8)
        offset = 0
        while offset < length:
            base = (addr + offset) & ~(BEAT - 1)
            start = (addr + offset) - base
            count = min(BEAT - start, length - offset)
            if base in self.data:
                out[offset:offset + count] = self.data[base][start:start + count]
            offset += count
        return out

    def copy(self):
        other = ByteMemory()
        other.data = {k: v.copy() for k, v in self.data.items()}
        other.defined = {k: v.copy() for k, v in self.defined.items()}
        return other

    def beats(self, defined_only=True):
        """(address, mask, 64 bytes) for every beat with a defined byte."""
        for base in sorted(self.data):
            defined = self.defined[base]
            if defined_only and not defined.any():
                continue
            mask = int(np.packbits(defined[::-1]).view(">u8")[0]) if defined.any() else 0
            yield base, mask, self.data[base]


def beat_hex(data):
    """128 hex digits, byte 0 the two rightmost digits."""
    return bytes(data[::-1]).hex()
