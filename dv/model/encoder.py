import numpy as np

from . import code


def _aligned(column, shift):
    # row-aligned view of a column: lane z holds bit (z + shift) mod Zc
    return np.roll(column, -int(shift))


def encode_block(info_bits, bg, zc):
    """Codeword of N + 2 Zc bits for K information bits (filler given as 0)."""
    g = code.graph(bg, zc)
    kb = g.kb
    word = np.zeros((g.cols, zc), dtype=np.uint8)
    word[:kb] = np.asarray(info_bits, dtype=np.uint8).reshape(kb, zc)

    # core parity from the double-diagonal rows
    partial = np.zeros((code.CORE_LAYERS, zc), dtype=np.uint8)
    for row in range(code.CORE_LAYERS):
        for col in range(kb):
            if g.present[row, col]:
                partial[row] ^= _aligned(word[col], g.shift[row, col])
    first = kb
    shifts = [int(g.shift[row, first]) for row in range(code.CORE_LAYERS) if g.present[row, first]]
    odd = [s for s in shifts if shifts.count(s) % 2 == 1]
    if len(odd) != 1:
        raise ValueError("unexpected core parity structure")
    word[first] = np.roll(np.bitwise_xor.reduce(partial, axis=0), odd[0])
    for row in range(code.CORE_LAYERS - 1):
        acc = partial[row].copy()
        for col in range(kb, kb + row + 1):
            if g.present[row, col]:
                acc ^= _aligned(word[col], g.shift[row, col])
        word[kb + row + 1] = acc

    # extension parity
    for row in range(code.CORE_LAYERS, g.rows):
        acc = np.zeros(zc, dtype=np.uint8)
        for col in range(kb + code.CORE_LAYERS):
            if g.present[row, col]:
                acc ^= _aligned(word[col], g.shift[row, col])
        word[kb + row] = acc

    word = word.reshape(-1)
    if not g.syndrome_ok(word):
        raise AssertionError("encoder produced a word that fails the parity checks")
    return word
