import numpy as np

WINDOW = 64


def ring(seg, k0):
    """Circular-buffer positions in transmission order, filler skipped."""
    start, stop = seg.cb_filler
    positions = (k0 + np.arange(seg.ncb)) % seg.ncb
    keep = (positions < start) | (positions >= stop)
    return positions[keep]


def select(codeword, seg, k0, e, qm):
    """Bit selection and interleaving of one block, E coded bits."""
    order = ring(seg, k0)
    cb = np.asarray(codeword, dtype=np.uint8)[2 * seg.zc:]
    entries = cb[order[np.arange(e) % len(order)]]
    # e-sequence entry j E/Qm + k goes to output bit k Qm + j
    return entries.reshape(qm, e // qm).T.reshape(-1)


def entry_positions(seg, k0, e, qm):
    """Codeword position of every LLR of the block, in stream order."""
    order = ring(seg, k0)
    symbols = e // qm
    t = np.arange(e)
    entry = (t % qm) * symbols + t // qm
    return order[entry % len(order)] + 2 * seg.zc


def accumulation_order(e, qm):
    """LLR indices in the order they are added: windows, then streams, then symbols."""
    t = np.arange(e)
    symbol = t // qm
    stream = t % qm
    return t[np.lexsort((symbol, stream, symbol // WINDOW))]


def accumulate(llrs, seg, k0, qm):
    """Combined soft values of a block and the set of positions received."""
    e = len(llrs)
    total = seg.n + 2 * seg.zc
    soft = np.zeros(total, dtype=np.int32)
    received = np.zeros(total, dtype=bool)
    position = entry_positions(seg, k0, e, qm)
    ordered = accumulation_order(e, qm)
    pos = position[ordered]
    val = np.asarray(llrs, dtype=np.int32)[ordered]
    received[pos] = True

    # fold per position in add order, rank r being the r-th add to that position
    by_position = np.argsort(pos, kind="stable")
    sorted_pos = pos[by_position]
    first = np.searchsorted(sorted_pos, sorted_pos, side="left")
    rank = np.arange(e) - first
    for r in range(int(rank.max()) + 1 if e else 0):
        sel = by_position[rank == r]
        soft[pos[sel]] = np.clip(soft[pos[sel]] + val[sel], -127, 127)
    return soft, received
