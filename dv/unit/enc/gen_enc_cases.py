#!/usr/bin/env python3
"""Encoder core unit cases, the expected codewords from dv/model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3]))

from dv.model import code, encoder, params  # noqa: E402

SEED = 11


def lift(zc):
    set_idx = code.set_index(zc)
    a = code.lifting_sets()[set_idx][0]
    j = (zc // a).bit_length() - 1
    assert a << j == zc
    return set_idx, a, j


def block(rng, bg, zc, kprime=None):
    kb = code.INFO_COLS[bg]
    k = kb * zc
    kprime = k if kprime is None else kprime
    info = np.zeros(k, dtype=np.uint8)
    info[:kprime] = rng.integers(0, 2, kprime, dtype=np.uint8)
    word = encoder.encode_block(info, bg, zc).reshape(-1, zc)
    set_idx, a, j = lift(zc)
    lines = [f"block {int(bg == 2)} {zc} {set_idx} {a} {j} {kprime} {k} {word.shape[0]}"]
    for column in word:
        value = int("".join(str(int(b)) for b in column[::-1]), 2)
        lines.append(f"{value:x}")
    return lines


def segmented(rng, a, bg):
    seg = params.segment(a, bg)
    assert seg.c == 1
    return block(rng, bg, seg.zc, seg.kprime), seg


def cases(max_zc, rng):
    out = []
    for bg in (1, 2):
        for set_idx, sizes in enumerate(code.lifting_sets()):
            fitting = [z for z in sizes if z <= max_zc]
            picked = {fitting[0], fitting[-1], int(rng.choice(fitting))}
            if max_zc <= 32:
                picked = set(fitting)
            for zc in sorted(picked):
                out += block(rng, bg, zc)
    # largest filler of each base graph, and BG2 columns made only of filler
    if max_zc >= 384:
        lines, seg = segmented(rng, 7721, 1)
        assert seg.zc == 384 and seg.f == 703
        out += lines
        lines, seg = segmented(rng, 3505, 2)
        assert seg.zc == 384 and seg.f == 319
        out += lines
    lines, seg = segmented(rng, 104, 2)
    assert seg.zc == 20 and seg.f == 80
    out += lines
    return out


def perf_cases(rng, count):
    out = []
    for _ in range(count):
        out += block(rng, 1, 384)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    (out / "enc_l384.cases").write_text("\n".join(cases(384, rng)) + "\n")
    (out / "enc_l32.cases").write_text("\n".join(cases(32, rng)) + "\n")
    (out / "enc_perf.cases").write_text("\n".join(perf_cases(rng, 6)) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
