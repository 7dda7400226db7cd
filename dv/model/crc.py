import functools

import numpy as np

POLYS = {
    "24A": (24, 0x1864CFB),
    "24B": (24, 0x1800063),
    "16": (16, 0x11021),
}


@functools.lru_cache(maxsize=None)
def _table(name):
    width, poly = POLYS[name]
    table = []
    for byte in range(256):
        reg = byte << (width - 8)
        for _ in range(8):
            reg <<= 1
            if reg >> width:
                reg ^= poly
        table.append(reg)
    return table


def remainder(bits, name):
    """CRC register after shifting in bits, most significant first, from zero."""
    width, poly = POLYS[name]
    mask = (1 << width) - 1
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1)
    whole = len(bits) // 8 * 8
    table = _table(name)
    reg = 0
    for byte in np.packbits(bits[:whole]).tolist():
        reg = ((reg << 8) & mask) ^ table[(reg >> (width - 8)) ^ byte]
    for bit in bits[whole:].tolist():
        top = (reg >> (width - 1)) & 1
        reg = (reg << 1) & mask
        if top ^ bit:
            reg ^= poly & mask
    return reg


def attach(bits, name):
    width = POLYS[name][0]
    reg = remainder(bits, name)
    tail = np.array([(reg >> (width - 1 - i)) & 1 for i in range(width)], dtype=np.uint8)
    return np.concatenate([np.asarray(bits, dtype=np.uint8), tail])


def check(bits, name):
    return remainder(bits, name) == 0
