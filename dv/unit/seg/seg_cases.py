#!/usr/bin/env python3
"""Descriptor cases and expected block tokens for the segmentation calculator test.

Code-block segmentation (C, K', Zc, K, F) comes from py3gpp's getCBSInfo. Ncb, k0, E_r and
the buffer offsets follow 3GPP TS 38.212 clauses 5.4.2.1 and 5.4.2.2 and are computed here
without reference to the RTL. The soft-buffer block size is worked out here column by column,
apart from the bit-true model, so that the two cross-check each other.
"""

import argparse
import random

from py3gpp.nrDLSCHInfo import getCBSInfo, getZarray

ST_OK = 0x00
ST_DESC_ERROR = 0x10
ST_UNSUPPORTED = 0x11
ST_ABORTED = 0x21

DEFAULT_OFFSETS = {1: (2, 1), 2: (3, 4)}
K0_NUMERATOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

FIELDS = ("opcode bg2 rv qm layers_minus1 early_term retry csi harq report offset_override "
          "retry_offset_override lbrm tbs g max_iter offset retry_offset tbs_lbrm harq_stride "
          "kill_after harq_format").split()

# encoder and combiner built, per lane setting
FEATURES = {384: True, 96: False}

CODE_BITS = {0: 8, 1: 6, 2: 4}

# value of a block key that the bench does not compare
UNCHECKED = -1


def lifting(zc):
    for set_idx, row in enumerate(getZarray()):
        if zc in row:
            return set_idx, row[0], row.index(zc)
    raise ValueError(zc)


def harq_block_bytes(fmt, ncb, zc):
    """S: every column in whole bytes of its own, the block rounded up to 64 bytes."""
    total = 0
    for start in range(0, ncb, zc):
        lanes = min(zc, ncb - start)
        bits = CODE_BITS[fmt] * lanes
        total += bits // 8 + (bits % 8 != 0)
    return (total + 63) // 64 * 64


def expect(desc, lanes, features, retry_built=True):
    """Return (status, blocks, list of block dicts) for one descriptor."""
    qm = desc["qm"]
    layers = desc["layers_minus1"] + 1
    bgn = 2 if desc["bg2"] else 1
    if desc["opcode"] not in (1, 2):
        return ST_DESC_ERROR, 0, []
    missing = not features and (desc["opcode"] == 2 or desc["harq"])
    if missing or (desc["retry"] and not retry_built):
        return ST_UNSUPPORTED, 0, []
    a = desc["tbs"]
    if a == 0 or a % 8 or a >= 2**32:
        return ST_DESC_ERROR, 0, []
    crc_len = 24 if a > 3824 else 16
    info = getCBSInfo(a + crc_len, bgn)
    c = int(info["C"])
    if c > 152:
        return ST_DESC_ERROR, 0, []
    bad = (qm not in (1, 2, 4, 6, 8) or desc["max_iter"] == 0 or desc["g"] == 0
           or (desc["lbrm"] and desc["tbs_lbrm"] == 0))
    if bad:
        return ST_DESC_ERROR, c, []
    zc = int(info["Zc"])
    k = int(info["K"])
    k_prime = k - int(info["F"])
    if zc > lanes:
        return ST_DESC_ERROR, c, []
    n = 66 * zc if bgn == 1 else 50 * zc
    ncb = n
    if desc["lbrm"]:
        ncb = min(n, (3 * desc["tbs_lbrm"]) // (2 * c))
    # the buffer must reach past the filler range, which ends at K - 2 Zc
    if ncb <= k - 2 * zc:
        return ST_DESC_ERROR, c, []
    # each block of HARQ soft bits starts on a 64-byte boundary
    stride = harq_block_bytes(desc["harq_format"], ncb, zc)
    if desc["harq"] and c * stride > desc["harq_stride"]:
        return ST_DESC_ERROR, c, []
    k0 = (K0_NUMERATOR[bgn][desc["rv"]] * ncb // n) * zc
    g = desc["g"]
    if g % (qm * layers):
        return ST_DESC_ERROR, c, []
    symbols = g // (qm * layers)
    # a block with no coded bits
    if symbols < c:
        return ST_DESC_ERROR, c, []
    e_list = []
    for r in range(c):
        if r <= c - (symbols % c) - 1:
            e_list.append(layers * qm * (symbols // c))
        else:
            e_list.append(layers * qm * -(-symbols // c))
    if max(e_list) >= 2**20:
        return ST_DESC_ERROR, c, []
    set_idx, zc_a, zc_j = lifting(zc)
    offset = desc["offset"] if desc["offset_override"] else DEFAULT_OFFSETS[bgn][0]
    retry_offset = (desc["retry_offset"] if desc["retry_offset_override"]
                    else DEFAULT_OFFSETS[bgn][1])
    blocks = []
    llr = 0
    csi = 0
    for r in range(c):
        blocks.append(dict(block=r, blocks=c, zc=zc, set_idx=set_idx, zc_a=zc_a, zc_j=zc_j,
                           k_prime=k_prime, k=k, n=n, ncb=ncb, k0=k0, e=e_list[r], qm=qm,
                           tb_crc_in_block=int(c == 1), tb_crc24=int(a > 3824),
                           max_iter=desc["max_iter"], offset=offset, retry_offset=retry_offset,
                           early_term=desc["early_term"], retry=desc["retry"], bg2=desc["bg2"],
                           llr_offset=llr, csi_offset=csi,
                           harq_block_bytes=stride if desc["harq"] else UNCHECKED,
                           harq_format=desc["harq_format"] if desc["harq"] else UNCHECKED))
        llr += e_list[r]
        csi += e_list[r] // qm
    return ST_OK, c, blocks


BLOCK_KEYS = ("block blocks zc set_idx zc_a zc_j k_prime k n ncb k0 e qm tb_crc_in_block "
              "tb_crc24 max_iter offset retry_offset early_term retry bg2 llr_offset "
              "csi_offset harq_block_bytes harq_format").split()


def base_desc(rng):
    bg2 = rng.random() < 0.4
    tbs_max = 579984 if bg2 else 1280424
    pick = rng.random()
    if pick < 0.3:
        tbs = 8 * rng.randint(1, 120)
    elif pick < 0.7:
        tbs = 8 * rng.randint(1, 3000)
    else:
        tbs = 8 * rng.randint(1, tbs_max // 8)
    qm = rng.choice((1, 2, 4, 6, 8))
    layers_minus1 = rng.randint(0, 3)
    crc_len = 24 if tbs > 3824 else 16
    c = int(getCBSInfo(tbs + crc_len, 2 if bg2 else 1)["C"])
    sym = rng.randint(c, c * rng.choice((40, 400, 4000, 20000)))
    if rng.random() < 0.5:
        tbs_lbrm = rng.randint(1, 2**22)
    else:
        tbs_lbrm = int(tbs * rng.uniform(0.5, 3.0)) + 8
    return dict(opcode=1, bg2=int(bg2), rv=rng.randint(0, 3), qm=qm,
                layers_minus1=layers_minus1, early_term=rng.randint(0, 1),
                retry=rng.randint(0, 1), csi=rng.randint(0, 1), harq=0, report=rng.randint(0, 1),
                offset_override=rng.randint(0, 1), retry_offset_override=rng.randint(0, 1),
                lbrm=int(rng.random() < 0.3), tbs=tbs, g=sym * qm * (layers_minus1 + 1),
                max_iter=rng.randint(1, 63), offset=rng.randint(0, 31),
                retry_offset=rng.randint(0, 31), tbs_lbrm=tbs_lbrm,
                harq_stride=64 * rng.randint(0, 2**20), kill_after=-1, harq_format=0)


def directed(rng):
    cases = []

    def add(**changes):
        desc = base_desc(rng)
        desc.update(changes)
        cases.append(desc)

    # segmentation edges
    add(bg2=0, tbs=8, qm=2, layers_minus1=0, g=400)
    add(bg2=1, tbs=8, qm=2, layers_minus1=0, g=400)
    for tbs in (176, 184, 528, 536, 616, 624, 3816, 3824, 3832, 3840, 8424, 8448, 8456):
        add(bg2=1, tbs=tbs)
        add(bg2=0, tbs=tbs)
    add(bg2=0, tbs=1280424, qm=8, layers_minus1=3, g=32 * 152 * 20000)
    add(bg2=0, tbs=1280432)
    add(bg2=1, tbs=579984, qm=8, layers_minus1=3, g=32 * 152 * 1000)
    add(bg2=1, tbs=579992)
    # limited buffer, including the clamp at N and tiny references
    add(bg2=0, tbs=100000, lbrm=1, tbs_lbrm=100000, rv=2)
    add(bg2=0, tbs=100000, lbrm=1, tbs_lbrm=2**32 - 1, rv=3)
    add(bg2=1, tbs=20000, lbrm=1, tbs_lbrm=5000, rv=1)
    # validation
    add(opcode=0)
    add(opcode=3)
    add(opcode=2)
    add(opcode=2, bg2=0, tbs=100000, lbrm=1, tbs_lbrm=100000, rv=2)
    add(opcode=2, bg2=1, tbs=600, rv=3, qm=4, layers_minus1=1, g=8 * 333)
    add(harq=1)
    # harq stride: C S against HARQ_STRIDE, at and one word below the need
    add(harq=1, bg2=0, tbs=100000, lbrm=0, qm=2, layers_minus1=0, g=24000,
        harq_stride=12 * 25344)
    add(harq=1, bg2=0, tbs=100000, lbrm=0, qm=2, layers_minus1=0, g=24000,
        harq_stride=12 * 25344 - 64)
    add(harq=1, bg2=1, tbs=200, lbrm=1, tbs_lbrm=420, harq_stride=640, qm=2, layers_minus1=0, g=2000)
    add(harq=1, bg2=1, tbs=200, lbrm=1, tbs_lbrm=420, harq_stride=576, qm=2, layers_minus1=0, g=2000)
    add(harq=1, harq_stride=0)
    # limited buffer at the end of the filler range and one position past it
    add(bg2=1, tbs=200, lbrm=1, tbs_lbrm=149, rv=0, qm=2, layers_minus1=0, g=2000)
    add(bg2=1, tbs=200, lbrm=1, tbs_lbrm=150, rv=0, qm=2, layers_minus1=0, g=2000)
    add(bg2=1, tbs=200, lbrm=1, tbs_lbrm=151, rv=3, qm=2, layers_minus1=0, g=2000)
    add(bg2=0, tbs=100000, lbrm=1, tbs_lbrm=1, rv=0, qm=2, layers_minus1=0, g=2000)
    # symbols against blocks
    add(bg2=0, tbs=100000, lbrm=0, qm=2, layers_minus1=1, g=4 * 11)
    add(bg2=0, tbs=100000, lbrm=0, qm=2, layers_minus1=1, g=4 * 12)
    add(bg2=0, tbs=100000, lbrm=0, qm=2, layers_minus1=1, g=4 * 13)
    add(tbs=0)
    add(tbs=12)
    add(qm=3)
    add(qm=0)
    add(max_iter=0)
    add(g=0)
    add(g=7, qm=2, layers_minus1=0)
    add(lbrm=1, tbs_lbrm=0)
    add(tbs=8000, qm=1, layers_minus1=0, g=2**21)
    add(tbs=8000, bg2=0, qm=1, layers_minus1=0, g=2 * 2**20 - 2)
    add(tbs=8000, bg2=0, qm=1, layers_minus1=0, g=2 * 2**20 - 1)
    add(tbs=8000, bg2=0, qm=1, layers_minus1=0, g=2 * 2**20 + 1)
    add(tbs=2**32 - 8)
    add(opcode=0, tbs=0, harq=1)
    add(harq=1, tbs=0)
    # harq stride in each format: C = 12 at Zc 384 fits 12 S in formats 1 and 2, and one word
    # less does not
    for fmt, stride in ((0, 25344), (1, 19008), (2, 12672)):
        for less in (0, 64):
            for job_fmt in (fmt, 0):
                add(harq=1, harq_format=job_fmt, bg2=0, tbs=100000, lbrm=0, qm=2,
                    layers_minus1=0, g=24000, harq_stride=12 * stride - less)
    # odd Zc 7 with a short last column: Ncb 90 gives S of 128, 128 and 64 bytes
    for fmt in (0, 1, 2):
        for stride in (64, 128):
            add(harq=1, harq_format=fmt, bg2=1, tbs=24, lbrm=1, tbs_lbrm=60, rv=1, qm=2,
                layers_minus1=0, g=300, harq_stride=stride)
    # odd Zc 7 in BG1 with Ncb 300 (S of 320 and 192 bytes), and Zc 28 with the full buffer
    for fmt in (1, 2):
        add(harq=1, harq_format=fmt, bg2=0, tbs=120, lbrm=1, tbs_lbrm=200, rv=2, qm=2,
            layers_minus1=0, g=500, harq_stride=192)
        add(harq=1, harq_format=fmt, bg2=1, tbs=200, lbrm=0, qm=2, layers_minus1=0, g=2000,
            harq_stride=1088)
    # kills during emission and during the calculation
    add(bg2=0, tbs=400000, qm=2, layers_minus1=0, g=2 * 50 * 2000, kill_after=5)
    add(bg2=0, tbs=200000, kill_after=0)
    add(bg2=1, tbs=200000, kill_after=1)
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=300)
    parser.add_argument("--lanes", type=int, nargs="+", default=[384, 96])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = directed(rng)
    count = len(cases)
    cases += [base_desc(rng) for _ in range(args.random)]

    # half the random cases become HARQ jobs in a random format
    for desc in cases[count:]:
        if rng.random() < 0.5:
            desc["harq"] = 1
            desc["harq_format"] = rng.randint(0, 2)
    with open(args.out, "w") as out:
        out.write(f"{len(cases)} {len(args.lanes)}\n")
        for desc in cases:
            out.write(" ".join(str(desc[f]) for f in FIELDS) + "\n")
            for lanes in args.lanes:
                status, c, blocks = expect(desc, lanes, FEATURES[lanes])
                out.write(f"{status} {c} {len(blocks)}\n")
                for blk in blocks:
                    out.write(" ".join(str(blk[key]) for key in BLOCK_KEYS) + "\n")


if __name__ == "__main__":
    main()
