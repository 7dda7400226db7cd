#!/usr/bin/env python3
"""Rate-recovery vectors for the input-path unit test, expected values from dv/model."""

import argparse
import dataclasses
import pathlib
import sys
import types

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3]))

from dv.model import job as model_job  # noqa: E402
from dv.model import params, ratematch, vecio  # noqa: E402

COMMAND = "python3 dv/unit/rr/gen_rr_unit.py"
SEED = 7


@dataclasses.dataclass
class Case:
    seg: object
    qm: int
    e: int
    rv: int = 0
    k0: int = -1
    scale: int = 0x100
    csi: bool = False
    llr: str = "random"


def vector(case, rng):
    seg = case.seg
    k0 = case.k0 if case.k0 >= 0 else params.start_position(seg, case.rv)
    if case.llr == "random":
        llr = rng.integers(-128, 128, case.e, dtype=np.int64)
    elif case.llr == "small":
        llr = rng.integers(-6, 7, case.e, dtype=np.int64)
    else:
        raise ValueError(case.llr)
    llr_bytes = llr.astype(np.int8).tobytes()
    symbols = case.e // case.qm
    if case.csi:
        csi = rng.integers(0, 256, symbols, dtype=np.int64)
        csi[rng.random(symbols) < 0.2] = 64
        gains = np.maximum(csi[np.arange(case.e) // case.qm], 64)
        csi_bytes = csi.astype(np.uint8).tobytes()
    else:
        gains = np.full(case.e, 64, dtype=np.int64)
        csi_bytes = b""
    c = model_job.front_end(model_job.to_signed(llr_bytes), case.scale, gains)
    soft, received = ratematch.accumulate(c, seg, k0, case.qm)
    job = types.SimpleNamespace(bg2=int(seg.bg == 2), qm=case.qm, scale=case.scale, csi=int(case.csi))
    block = types.SimpleNamespace(k0=k0, e=case.e, start=0, received=received, soft=soft)
    return vecio.rr_lines(job, seg, block, llr_bytes, csi_bytes)


def unit_cases():
    big = params.segment(8000, 1)
    full = params.segment(8424, 1)
    small = params.segment(24, 1)
    bg2 = params.segment(3800, 2)
    limited = params.segment(8000, 1, True, 10000)
    mid = params.segment(1000, 2)
    mid_limited = params.segment(1000, 2, True, 700)
    cases = [
        Case(big, 1, 25344),
        Case(big, 2, 2 * (big.ncb - big.f)),
        Case(full, 2, 2 * full.ncb, rv=2),
        Case(big, 2, 12000, rv=1),
        Case(big, 4, 12000, rv=2),
        Case(big, 6, 12000, rv=3),
        Case(big, 8, 12000, rv=0),
        Case(big, 1, 9000, rv=3),
        Case(big, 6, 6 * (64 * 3 + 5), rv=1),
        Case(big, 6, 12000, rv=2, scale=0x40, csi=True),
        Case(big, 8, 16000, rv=0, scale=0x30, csi=True),
        Case(big, 1, 4000, rv=2, scale=0x50, csi=True),
        Case(bg2, 4, 20000, rv=1),
        Case(bg2, 2, 7000, rv=3, scale=0x60, csi=True),
        Case(small, 1, 130),
        Case(small, 2, 1000, rv=1),
        Case(small, 4, 3000, rv=2),
        Case(small, 6, 600, rv=3, scale=0x80, csi=True),
        Case(small, 8, 2048, llr="small"),
        Case(limited, 2, 20000, rv=2),
        Case(limited, 4, 6000, rv=3),
        Case(mid_limited, 6, 1800, rv=1),
        Case(mid_limited, 2, 5000, rv=3, llr="small"),
        Case(mid, 4, 4000, rv=2, scale=0x90, csi=True),
        Case(big, 4, 8000, k0=7300),
        Case(dataclasses.replace(small, ncb=38), 2, 200, k0=37),
        Case(dataclasses.replace(small, ncb=41), 1, 100, k0=30),
    ]
    return cases


def perf_cases():
    big = params.segment(8000, 1)
    full = params.segment(8424, 1)
    return [Case(big, 1, 25344), Case(big, 2, 64000), Case(big, 8, 64000), Case(full, 2, 64000)]


def write(path, cases, rng):
    lines = [vecio.header(COMMAND, SEED)]
    for case in cases:
        lines += vector(case, rng)
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    write(out / "rr_unit.rr", unit_cases(), rng)
    write(out / "rr_perf.rr", perf_cases(), rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())
