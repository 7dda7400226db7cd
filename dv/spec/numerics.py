"""Numerical rules of the numerics chapter, restated from the text alone.

Nothing here is shared with dv/model, so that a rule the model and the RTL
both get wrong still shows up as a difference.
"""

from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _load_basegraph

SCHEDULE = Path(__file__).resolve().parents[2] / "rtl" / "core" / "uln_code_schedule.txt"

CHANNEL_MAX = 31
SOFT_MAX = 127
APP_MAX = 255
FILLER_VALUE = 127
WINDOW_SYMBOLS = 64

CRC_POLY = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "16": (16, 0x1021),
}

K0_NUMERATOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def sat(x, limit):
    return np.minimum(np.maximum(x, -limit), limit)


# llr front end

def input_llr(x):
    x = np.asarray(x, dtype=np.int64)
    return np.where(x == -128, -127, x)


def channel_llr(x, scale, csi=None):
    x = input_llr(x)
    gain = np.int64(64) if csi is None else np.maximum(np.asarray(csi, dtype=np.int64), 64)
    v = x * np.int64(scale) * gain
    magnitude = np.minimum((np.abs(v) + (1 << 13)) >> 14, CHANNEL_MAX)
    return (np.sign(v) * magnitude).astype(np.int64)


def csi_index(t, qm):
    return np.asarray(t) // qm


# block parameters

@dataclass(frozen=True)
class Block:
    bg: int
    a: int
    crc_len: int
    b: int
    c: int
    kprime: int
    kb: int
    zc: int
    set_index: int
    k: int
    f: int
    n: int


def block_params(a, bg):
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c, bprime = 1, b
    else:
        c = -(-b // (kcb - 24))
        bprime = b + 24 * c
    kprime = -(-bprime // c)
    if bg == 1:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    zc, set_index = min((z, i) for i, zs in enumerate(getZarray()) for z in zs if kb * z >= kprime)
    k = (22 if bg == 1 else 10) * zc
    n = (66 if bg == 1 else 50) * zc
    return Block(bg, a, crc_len, b, c, kprime, kb, zc, set_index, k, k - kprime, n)


def circular_size(blk, lbrm=False, tbs_lbrm=0):
    if not lbrm:
        return blk.n
    return min(blk.n, (3 * tbs_lbrm) // (2 * blk.c))


def block_sizes(g, layers, qm, c):
    unit = layers * qm
    per = g // unit
    low = unit * (per // c)
    high = unit * -(-per // c)
    return [low if r <= c - (per % c) - 1 else high for r in range(c)]


def k0(bg, rv, ncb, zc):
    return (K0_NUMERATOR[bg][rv] * ncb // ((66 if bg == 1 else 50) * zc)) * zc


# rate recovery

def filler_range(blk):
    # circular-buffer positions of the filler bits
    return blk.kprime - 2 * blk.zc, blk.k - 2 * blk.zc


def entry_positions(blk, ncb, start, e):
    lo, hi = filler_range(blk)
    order = (start + np.arange(ncb)) % ncb
    order = order[(order < lo) | (order >= hi)]
    return order[np.arange(e) % order.size]


def fold_order(e, qm):
    """Block LLR indices in the order in which their adds are made."""
    symbols = e // qm
    order = []
    for w in range(0, symbols, WINDOW_SYMBOLS):
        k = np.arange(w, min(w + WINDOW_SYMBOLS, symbols))
        for j in range(qm):
            order.append(k * qm + j)
    return np.concatenate(order)


def recover(blk, ncb, rv, qm, llrs):
    """Combined soft value and received flag of each circular-buffer position."""
    llrs = np.asarray(llrs, dtype=np.int64)
    e = llrs.size
    n_index = np.arange(e)
    entry = (n_index % qm) * (e // qm) + n_index // qm
    position = entry_positions(blk, ncb, k0(blk.bg, rv, ncb, blk.zc), e)[entry]
    soft = np.zeros(ncb, dtype=np.int64)
    received = np.zeros(ncb, dtype=bool)
    for n in fold_order(e, qm):
        p = position[n]
        soft[p] = min(max(soft[p] + llrs[n], -SOFT_MAX), SOFT_MAX)
        received[p] = True
    return soft, received


def harq_combine(blk, stored, soft):
    """Stored value after combining, for circular-buffer positions 0 to Ncb - 1."""
    out = sat(np.asarray(stored, dtype=np.int64) + np.asarray(soft, dtype=np.int64), SOFT_MAX)
    lo, hi = filler_range(blk)
    out[lo:hi] = FILLER_VALUE
    return out


def channel_bank(blk, ncb, soft, received=None):
    """Value read for every codeword position. With HARQ, received is None and soft is the combined buffer."""
    columns = 68 if blk.bg == 1 else 52
    bank = np.zeros(columns * blk.zc, dtype=np.int64)
    valid = np.ones(ncb, dtype=bool) if received is None else received
    cb = np.asarray(soft, dtype=np.int64)[:ncb]
    bank[2 * blk.zc:2 * blk.zc + ncb] = np.where(valid, cb, 0)
    bank[blk.kprime:blk.k] = FILLER_VALUE
    return bank


def top_column(blk, ncb, received=None, stored=None):
    written = np.zeros(ncb, dtype=bool)
    if received is not None:
        written |= received
    if stored is not None:
        written |= np.asarray(stored)[:ncb] != 0
    hits = np.nonzero(written)[0]
    if hits.size == 0:
        return -1
    return (hits[-1] + 2 * blk.zc) // blk.zc


def active_layers(bg, top):
    return 1 + max(3, top - (22 if bg == 1 else 10))


# code

@lru_cache(maxsize=None)
def base_graph(bg, set_index):
    return _load_basegraph(set_index, bg).astype(np.int64)


@lru_cache(maxsize=None)
def layer_order(bg):
    for line in SCHEDULE.read_text().splitlines():
        words = line.split()
        if words[:3] == ["bg", str(bg), "layers"]:
            return tuple(int(x) for x in words[3:])
    raise ValueError(f"no layer order for BG{bg} in {SCHEDULE}")


# check node

def check_update(q, offset):
    """q holds one layer's Q values, edges in ascending column order on axis 0.

    Returns the stored form (min1', min2', idx, signs) and the new messages.
    """
    q = np.asarray(q, dtype=np.int64)
    m = np.minimum(np.abs(q), CHANNEL_MAX)
    lanes = np.arange(q.shape[1])
    idx = np.argmin(m, axis=0)
    min1 = m[idx, lanes]
    others = m.copy()
    others[idx, lanes] = CHANNEL_MAX + 1
    min2 = others.min(axis=0)
    min1 = np.maximum(min1 - offset, 0)
    min2 = np.maximum(min2 - offset, 0)
    signs = (q < 0).astype(np.int64)
    stored = (min1, min2, idx, signs)
    return stored, expand(stored)


def expand(stored):
    min1, min2, idx, signs = stored
    total = np.bitwise_xor.reduce(signs, axis=0)
    edge = np.arange(signs.shape[0])[:, None]
    magnitude = np.where(edge == idx[None], min2[None], min1[None])
    return np.where((signs ^ total[None]) == 1, -magnitude, magnitude)


def layer_update(app_read, r_old, offset):
    q = sat(app_read - r_old, APP_MAX)
    stored, r_new = check_update(q, offset)
    return stored, r_new, sat(q + r_new, APP_MAX)


def hard(x):
    return (np.asarray(x) < 0).astype(np.int64)


# decoder

@dataclass
class Attempt:
    bits: np.ndarray
    iterations: int
    syndrome: bool


def set_of(zc):
    return next(i for i, sizes in enumerate(getZarray()) if zc in sizes)


def decode(bg, zc, bank, active, offset, max_iter, early):
    bgm = base_graph(bg, set_of(zc))
    lanes = np.arange(zc)
    layers = [l for l in layer_order(bg) if l < active]
    edges = {}
    for l in layers:
        cols = np.nonzero(bgm[l] >= 0)[0]
        edges[l] = (cols[:, None] * zc + (lanes[None] + bgm[l, cols][:, None] % zc) % zc)
    app = np.asarray(bank, dtype=np.int64).copy()
    stored = {l: None for l in layers}
    good = 0
    sweeps = 0
    for sweep in range(max_iter):
        sweeps += 1
        for l in layers:
            where = edges[l]
            read = app[where]
            r_old = np.zeros_like(read) if stored[l] is None else expand(stored[l])
            stored[l], _, new = layer_update(read, r_old, offset)
            app[where] = new
            parity = np.bitwise_xor.reduce(hard(new), axis=0)
            if parity.any():
                good = 0
            elif (hard(new) != hard(read)).any():
                good = 1
            else:
                good += 1
            if early and good >= len(layers):
                return Attempt(hard(app), sweeps, True)
    return Attempt(hard(app), sweeps, good >= len(layers))


def crc_remainder(bits, kind):
    width, poly = CRC_POLY[kind]
    mask = (1 << width) - 1
    register = 0
    for bit in np.asarray(bits, dtype=np.int64):
        feedback = ((register >> (width - 1)) & 1) ^ int(bit)
        register = (register << 1) & mask
        if feedback:
            register ^= poly
    return register


def crc_kind(blk):
    if blk.c > 1:
        return "24B"
    return "24A" if blk.crc_len == 24 else "16"


@dataclass
class Result:
    bits: np.ndarray
    iterations: int
    syndrome: bool
    crc_ok: bool
    retried: bool


def decode_block(blk, bank, active, offset, retry_offset, max_iter, early, retry):
    first = decode(blk.bg, blk.zc, bank, active, offset, max_iter, early)
    ok = crc_remainder(first.bits[:blk.kprime], crc_kind(blk)) == 0
    if ok or not retry:
        return Result(first.bits, first.iterations, first.syndrome, ok, False)
    second = decode(blk.bg, blk.zc, bank, active, retry_offset, max_iter, early)
    ok = crc_remainder(second.bits[:blk.kprime], crc_kind(blk)) == 0
    return Result(second.bits, second.iterations, second.syndrome, ok, True)


def offsets(bg, register_bg1, register_bg2, override, descriptor_offset, retry_override, descriptor_retry):
    register = register_bg1 if bg == 1 else register_bg2
    offset = descriptor_offset if override else register & 0x1F
    retry = descriptor_retry if retry_override else (register >> 8) & 0x1F
    return offset, retry


# job

REGISTER_DEFAULTS = {"OFFSET_BG1": 0x302, "OFFSET_BG2": 0x203}


def soft_stride(ncb):
    return -(-ncb // 64) * 64


def bits_to_bytes(bits):
    bits = np.asarray(bits, dtype=np.int64)
    out = bytearray(-(-bits.size // 8))
    for i, bit in enumerate(bits):
        if bit:
            out[i // 8] |= 0x80 >> (i % 8)
    return bytes(out)


@dataclass
class JobResult:
    blocks: list
    banks: list
    payload: bytes
    reports: list
    tb_crc_ok: bool
    blocks_failed: int
    iter_max: int
    iter_total: int
    retry_used: bool


def decode_job(d, llr_bytes, csi_bytes=None, registers=None, harq_memory=None):
    """d holds the descriptor fields by their interface names; harq_memory maps a process to a bytearray."""
    registers = registers or REGISTER_DEFAULTS
    bg = 2 if d.get("BG2", 0) else 1
    qm = d["QM"]
    layers = d.get("LAYERS", 1)
    blk = block_params(d["TBS"], bg)
    ncb = circular_size(blk, d.get("LBRM", 0), d.get("TBS_LBRM", 0))
    offset, retry_offset = offsets(bg, registers["OFFSET_BG1"], registers["OFFSET_BG2"],
                                   d.get("OFFSET_OVERRIDE", 0), d.get("OFFSET", 0),
                                   d.get("RETRY_OFFSET_OVERRIDE", 0), d.get("RETRY_OFFSET", 0))
    x = np.frombuffer(bytes(llr_bytes), dtype=np.int8).astype(np.int64)
    if d.get("CSI", 0):
        csi = np.frombuffer(bytes(csi_bytes), dtype=np.uint8).astype(np.int64)
        c = channel_llr(x, d["SCALE"], csi[csi_index(np.arange(x.size), qm)])
    else:
        c = channel_llr(x, d["SCALE"])
    stride = soft_stride(ncb)
    results, banks = [], []
    start = 0
    for r, e in enumerate(block_sizes(d["G"], layers, qm, blk.c)):
        soft, received = recover(blk, ncb, d.get("RV", 0), qm, c[start:start + e])
        start += e
        if d.get("HARQ", 0):
            memory = harq_memory.setdefault(d["HARQ_PID"], bytearray())
            if d.get("HARQ_FIRST", 0):
                stored = np.zeros(ncb, dtype=np.int64)
            else:
                raw = bytes(memory[r * stride:r * stride + ncb]).ljust(ncb, b"\0")
                stored = np.frombuffer(raw, dtype=np.int8).astype(np.int64)
            combined = harq_combine(blk, stored, soft)
            end = r * stride + ncb
            if len(memory) < end:
                memory.extend(bytes(end - len(memory)))
            memory[r * stride:end] = combined.astype(np.int8).tobytes()
            bank = channel_bank(blk, ncb, combined)
            top = top_column(blk, ncb, received, stored)
        else:
            bank = channel_bank(blk, ncb, soft, received)
            top = top_column(blk, ncb, received)
        banks.append(bank)
        results.append(decode_block(blk, bank, active_layers(bg, top), offset, retry_offset,
                                    d["MAX_ITER"], d.get("EARLY_TERM", 0), d.get("RETRY", 0)))

    if blk.c > 1:
        tb = np.concatenate([res.bits[:blk.kprime - 24] for res in results])
    else:
        tb = results[0].bits
    tb = tb[:blk.a + blk.crc_len]
    tb_ok = crc_remainder(tb, "24A" if blk.crc_len == 24 else "16") == 0
    reports = [(res.iterations & 0x3F) | (res.syndrome << 8) | (res.crc_ok << 9) | (res.retried << 10)
               for res in results]
    iterations = [res.iterations for res in results]
    return JobResult(results, banks, bits_to_bytes(tb[:blk.a]), reports, tb_ok,
                     sum(not res.crc_ok for res in results), max(iterations), sum(iterations),
                     any(res.retried for res in results))
