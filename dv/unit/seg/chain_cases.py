#!/usr/bin/env python3
"""Transport blocks, code blocks and expected output for the decode sequencing chain test.

The transport block CRC and the code-block segmentation with CRC24B come from py3gpp
(nrCRCEncode, nrCodeBlockSegmentLDPC). The stand-in cores return these code blocks as hard
decisions, so the payload, report words and job results expected here follow from the
standard alone.
"""

import argparse
import random

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrDLSCHInfo import getCBSInfo


def pack_bits(bits):
    value = 0
    for i, bit in enumerate(bits):
        value |= int(bit) << i
    return value


def make_job(rng, index, size_class):
    bg2 = rng.random() < 0.4
    if size_class == 0:
        tbs = 8 * rng.randint(1, 60)
    elif size_class == 1:
        tbs = 8 * rng.randint(60, 1200)
    else:
        tbs = 8 * rng.randint(1200, 5000)
    qm = rng.choice((1, 2, 4, 6, 8))
    layers = rng.randint(1, 4)
    crc = "24A" if tbs > 3824 else "16"
    payload = np.array([rng.randint(0, 1) for _ in range(tbs)], dtype=int)
    tb = nrCRCEncode(payload, crc)[:, 0]
    bgn = 2 if bg2 else 1
    info = getCBSInfo(len(tb), bgn)
    c = int(info["C"])
    k_prime = int(info["K"]) - int(info["F"])
    zc = int(info["Zc"])
    cbs = nrCodeBlockSegmentLDPC(tb, bgn)
    blocks = [list(cbs[:k_prime, r]) for r in range(c)]

    # a corrupted job gets one flipped payload bit in one block
    corrupt = rng.random() < 0.2
    failed = [False] * c
    if corrupt:
        r = rng.randrange(c)
        keep = k_prime - 24 if c > 1 else tbs
        pos = rng.randrange(min(keep, k_prime))
        blocks[r][pos] ^= 1
        failed[r] = True

    # payload as the concatenator must rebuild it
    stream = []
    for r in range(c):
        stream += blocks[r][:k_prime - 24] if c > 1 else blocks[r][:len(tb)]
    out_bits = stream[:tbs]
    out_bytes = [int("".join(str(b) for b in out_bits[8 * i:8 * i + 8]), 2)
                 for i in range(tbs // 8)]

    symbols = c * rng.randint(10, 400)
    g = symbols * qm * layers
    e_list = []
    for r in range(c):
        if r <= c - (symbols % c) - 1:
            e_list.append(layers * qm * (symbols // c))
        else:
            e_list.append(layers * qm * -(-symbols // c))

    iterations = [rng.randint(1, 40) for _ in range(c)]
    retried = [int(rng.random() < 0.2) for _ in range(c)]
    syndrome = [int(rng.random() < 0.9) for _ in range(c)]
    kill_mode = 0
    if rng.random() < 0.15:
        kill_mode = rng.choice((1, 2, 3, 100, 101))
    job = dict(bg2=int(bg2), rv=rng.randint(0, 3), qm=qm, layers_minus1=layers - 1,
               report=int(rng.random() < 0.7), tbs=tbs, g=g, max_iter=rng.randint(1, 63),
               kill=kill_mode, out_addr=rng.randrange(0, 2**40) | (index << 40),
               report_addr=rng.randrange(0, 2**40) | (index << 40) | (1 << 47),
               in_addr=rng.randrange(0, 2**47), csi_addr=rng.randrange(0, 2**47))
    tb_ok = int(not corrupt)
    summary = dict(c=c, k_prime=k_prime, zc=zc, status=0 if tb_ok else 1, tb_ok=tb_ok,
                   failed=sum(failed), iter_max=max(iterations), iter_total=sum(iterations),
                   retry=int(any(retried)))
    block_rows = []
    llr = 0
    csi = 0
    for r in range(c):
        block_rows.append((e_list[r], llr, csi, iterations[r], syndrome[r], int(not failed[r]),
                           retried[r], pack_bits(blocks[r])))
        llr += e_list[r]
        csi += e_list[r] // qm
    payload_value = sum(byte << (8 * i) for i, byte in enumerate(out_bytes))
    return job, summary, block_rows, payload_value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=60)
    parser.add_argument("--first-kill", type=int, default=0, help="kill mode forced on the first job")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    keys = "bg2 rv qm layers_minus1 report tbs g max_iter kill".split()
    with open(args.out, "w") as out:
        out.write(f"{args.jobs}\n")
        for index in range(args.jobs):
            job, summary, rows, payload = make_job(rng, index, index % 3)
            if index == 0 and args.first_kill:
                job["kill"] = args.first_kill
            out.write(" ".join(str(job[k]) for k in keys))
            out.write(" %x %x %x %x\n" % (job["out_addr"], job["report_addr"], job["in_addr"],
                                          job["csi_addr"]))
            out.write("%d %d %d %d %d %d %d %d %d\n" % (
                summary["c"], summary["k_prime"], summary["zc"], summary["status"],
                summary["tb_ok"], summary["failed"], summary["iter_max"], summary["iter_total"],
                summary["retry"]))
            for row in rows:
                out.write("%d %d %d %d %d %d %d %x\n" % row)
            out.write("%x\n" % payload)


if __name__ == "__main__":
    main()
