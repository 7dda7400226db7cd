import numpy as np

FORMAT_8BIT = 0
FORMAT_6BIT = 1
FORMAT_4BIT = 2

WIDTH = {FORMAT_8BIT: 8, FORMAT_6BIT: 6, FORMAT_4BIT: 4}

# (first code, first value, step shift) of each segment
SEGMENTS = {
    FORMAT_6BIT: ((0, 0, 0), (16, 16, 1), (24, 32, 3), (28, 64, 4)),
    FORMAT_4BIT: ((0, 0, 0), (2, 2, 1), (3, 4, 2), (5, 12, 3)),
}


def width(fmt):
    if fmt not in WIDTH:
        raise ValueError(f"HARQ format {fmt} is not 0, 1 or 2")
    return WIDTH[fmt]


def top_code(fmt):
    return (1 << (width(fmt) - 1)) - 1


def _segment(fmt, key, column):
    # first code, first value and shift of the last segment whose first code (column 0) or first
    # value (column 1) is at or below key
    table = np.array(SEGMENTS[fmt])
    index = np.zeros(key.shape, dtype=np.int64)
    for i in range(1, len(table)):
        index[key >= table[i, column]] = i
    return table[index, 0], table[index, 1], table[index, 2]


def expand(fmt, codes):
    """8-bit values of W-bit codes. Only the W low bits of each code are read."""
    w = width(fmt)
    raw = np.asarray(codes, dtype=np.int64) & ((1 << w) - 1)
    signed = np.where(raw >= 1 << (w - 1), raw - (1 << w), raw)
    if fmt == FORMAT_8BIT:
        return signed

    # the unused pattern -2^(W-1) reads as -V(T)
    magnitude = np.minimum(np.abs(signed), top_code(fmt))
    first_code, first_value, shift = _segment(fmt, magnitude, 0)
    value = first_value + ((magnitude - first_code) << shift)
    return np.where(signed < 0, -value, value)


def compress(fmt, values):
    """Signed W-bit codes of 8-bit values, rounded to nearest with ties away from zero."""
    top = top_code(fmt)
    x = np.asarray(values, dtype=np.int64)
    if x.size and (x.min() < -128 or x.max() > 127):
        raise ValueError("value outside a signed byte")
    if fmt == FORMAT_8BIT:
        return x.copy()

    magnitude = np.minimum(np.abs(x), 127)
    first_code, first_value, shift = _segment(fmt, magnitude, 1)
    half = (1 << shift) >> 1
    code = np.minimum(first_code + ((magnitude - first_value + half) >> shift), top)
    return np.where(x < 0, -code, code)


def column_bytes(fmt, lanes):
    return -(-width(fmt) * int(lanes) // 8)


def _columns(ncb, zc):
    ncb, zc = int(ncb), int(zc)
    if ncb <= 0 or zc <= 0:
        raise ValueError(f"Ncb {ncb} and Zc {zc} must be positive")
    count = -(-ncb // zc)
    return count, ncb - (count - 1) * zc


def block_bytes(fmt, ncb, zc):
    """D, the bytes of one block."""
    count, last = _columns(ncb, zc)
    return (count - 1) * column_bytes(fmt, zc) + column_bytes(fmt, last)


def soft_stride(fmt, ncb, zc):
    """S, D rounded up to 64 bytes, from one block of a job to the next."""
    return -(-block_bytes(fmt, ncb, zc) // 64) * 64


def pack(fmt, values, ncb, zc):
    """D bytes of one block from its Ncb 8-bit values, compressed in the given format."""
    values = np.asarray(values)
    if values.size != ncb:
        raise ValueError(f"{values.size} values for Ncb {ncb}")
    w = width(fmt)
    count, _ = _columns(ncb, zc)
    codes = np.zeros(count * zc, dtype=np.int64)
    codes[:ncb] = compress(fmt, values) & ((1 << w) - 1)

    # one row per column, each a little-endian bit string padded to B(Zc) bytes; the last column
    # keeps only its own B(L) bytes, whose high bits are the zero padding
    bits = ((codes[:, None] >> np.arange(w)) & 1).astype(np.uint8).reshape(count, zc * w)
    bits = np.pad(bits, ((0, 0), (0, 8 * column_bytes(fmt, zc) - zc * w)))
    return np.packbits(bits, axis=1, bitorder="little").tobytes()[:block_bytes(fmt, ncb, zc)]


def unpack(fmt, data, ncb, zc):
    """Ncb expanded 8-bit values of one block from its first D bytes."""
    data = bytes(data)
    size = block_bytes(fmt, ncb, zc)
    if len(data) < size:
        raise ValueError(f"{len(data)} bytes for a block of {size}")
    w = width(fmt)
    count, _ = _columns(ncb, zc)
    rows = np.zeros(count * column_bytes(fmt, zc), dtype=np.uint8)
    rows[:size] = np.frombuffer(data[:size], dtype=np.uint8)
    bits = np.unpackbits(rows.reshape(count, -1), axis=1, bitorder="little")[:, :zc * w]
    codes = bits.reshape(count * zc, w).astype(np.int64) @ (1 << np.arange(w, dtype=np.int64))
    return expand(fmt, codes[:ncb])
