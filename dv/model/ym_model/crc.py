# CRC24A, CRC24B and CRC16 of TS 38.212 5.1

import numpy as np

POLYS = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "16": (16, 0x1021),
}


def _byte_table(length, poly):
    table = []
    for byte in range(256):
        reg = byte << (length - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) if reg >> (length - 1) & 1 else reg << 1
            reg &= (1 << length) - 1
        table.append(reg)
    return table


_TABLES = {kind: _byte_table(*POLYS[kind]) for kind in POLYS}


def remainder(bits, kind):
    """CRC register after the bits, MSB-first, zero initial value."""
    length, poly = POLYS[kind]
    table = _TABLES[kind]
    mask = (1 << length) - 1
    bits = np.asarray(bits, dtype=np.uint8)
    head = len(bits) % 8
    reg = 0
    for bit in bits[:head]:
        feedback = ((reg >> (length - 1)) ^ int(bit)) & 1
        reg = ((reg << 1) ^ poly) & mask if feedback else (reg << 1) & mask
    for byte in np.packbits(bits[head:]).tolist():
        reg = ((reg << 8) & mask) ^ table[((reg >> (length - 8)) ^ byte) & 0xFF]
    return reg


def attach(bits, kind):
    """Bits followed by their CRC, first CRC bit the most significant."""
    length, _ = POLYS[kind]
    reg = remainder(bits, kind)
    parity = [(reg >> (length - 1 - i)) & 1 for i in range(length)]
    return np.concatenate([np.asarray(bits, dtype=np.uint8), np.array(parity, dtype=np.uint8)])


def check(bits, kind):
    """True when the bits end in a matching CRC."""
    return remainder(bits, kind) == 0
