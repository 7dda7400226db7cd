#!/usr/bin/env python3
"""Encode-path unit cases, expected coded bits and codewords from dv/model."""

import argparse
import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3]))

from dv.model import code, encoder, params  # noqa: E402
from dv.model import job as model_job  # noqa: E402

SEED = 11
LANES = 384
REGION = 64 * 1024
OUT_REGION = 32 * 1024
ST_OK = 0x00
ST_DESC_ERROR = 0x10

# when a case runs: among the others, alone for throughput, or around a reset
NORMAL, PERF, RESET_VICTIM, AFTER_RESET = range(4)


@dataclasses.dataclass
class Case:
    name: str
    bg: int
    tbs: int
    g: int
    qm: int
    rv: int = 0
    layers: int = 1
    lbrm: int = 0
    tbs_lbrm: int = 0
    kill_cycle: int = 0
    err_read: int = 0
    err_write: int = 0
    end_status: int = ST_OK
    phase: int = 0
    in_offset: int = -1
    out_offset: int = -1


CASES = [
    Case("bg1_crc16_qm2_rv0", bg=1, tbs=1000, g=3000, qm=2, rv=0),
    Case("bg2_qm4_rv1_g_odd_bytes", bg=2, tbs=2000, g=2004, qm=4, rv=1),
    Case("bg1_crc24a_qm6_rv2", bg=1, tbs=5000, g=6006, qm=6, rv=2),
    Case("bg2_multiblock_qm8_rv3", bg=2, tbs=8000, g=12000, qm=8, rv=3),
    Case("bg1_lbrm_qm1_rv3", bg=1, tbs=600, g=1500, qm=1, rv=3, lbrm=1, tbs_lbrm=1200),
    Case("bg2_max_filler_rv0", bg=2, tbs=104, g=500, qm=2, rv=0),
    Case("bg2_max_filler_rv2", bg=2, tbs=104, g=1202, qm=2, rv=2),
    Case("bg1_multiblock_qm2_rv1", bg=1, tbs=20000, g=30002, qm=2, rv=1),
    Case("bg1_zc2_rv1_k0_in_filler", bg=1, tbs=8, g=203, qm=1, rv=1),
    Case("bg2_lbrm_multiblock_qm4_rv2", bg=2, tbs=9000, g=9600, qm=4, rv=2, lbrm=1,
         tbs_lbrm=6000),
    Case("bg1_two_layers_qm4", bg=1, tbs=3000, g=4008, qm=4, rv=0, layers=2),
    Case("tb_crc16_past_last_beat", bg=2, tbs=504, g=1500, qm=2, rv=2),
    Case("tb_crc24a_past_last_beat", bg=1, tbs=4592, g=9000, qm=4, rv=3),
    Case("refused_job", bg=1, tbs=1000, g=3000, qm=2, end_status=ST_DESC_ERROR),
    Case("kill_mid_job", bg=1, tbs=24000, g=60000, qm=2, rv=0, kill_cycle=1500),
    Case("after_kill", bg=2, tbs=1600, g=3333, qm=1, rv=3),
    Case("kill_early_multiblock", bg=2, tbs=12000, g=16000, qm=2, rv=1, kill_cycle=150),
    Case("kill_before_first_block", bg=1, tbs=2000, g=4000, qm=2, kill_cycle=1),
    Case("after_early_kills", bg=2, tbs=5000, g=7002, qm=6, rv=0),
    Case("payload_read_error", bg=1, tbs=12000, g=20000, qm=4, err_read=1),
    Case("after_read_error", bg=1, tbs=4000, g=5000, qm=2, rv=2),
    Case("coded_write_error", bg=2, tbs=3000, g=9000, qm=6, err_write=1),
    Case("after_write_error", bg=1, tbs=800, g=2001, qm=1, rv=1),
    Case("bg1_z384_rate_third", bg=1, tbs=25000, g=3 * 25344, qm=2, rv=0, phase=PERF,
         in_offset=0, out_offset=0),
    Case("reset_victim", bg=1, tbs=20000, g=80000, qm=4, rv=2, phase=RESET_VICTIM),
    Case("first_job_after_reset", bg=2, tbs=3000, g=6000, qm=2, rv=1, phase=AFTER_RESET),
    Case("bg1_z384_rate_third_qm8", bg=1, tbs=25000, g=3 * 25344, qm=8, rv=0, phase=PERF,
         in_offset=0, out_offset=0),
]


# Zc = a * 2^j, a being the smallest size of the set that holds Zc
def zc_factors(zc):
    a = min(code.lifting_sets()[code.set_index(zc)])
    j = (zc // a).bit_length() - 1
    return a, j


def column_words(word, zc, cols):
    bits = np.asarray(word, dtype=np.uint8).reshape(cols, zc)
    words = []
    for col in range(cols):
        value = 0
        for lane in np.nonzero(bits[col])[0].tolist():
            value |= 1 << lane
        words.append(value)
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    lines = [f"jobs {len(CASES)}"]
    payload_bytes = []
    expect_bytes = []
    cw_words = []
    for index, case in enumerate(CASES):
        job = model_job.Job(op=2, bg2=int(case.bg == 2), rv=case.rv, qm=case.qm,
                            layers=case.layers, lbrm=case.lbrm, tbs_lbrm=case.tbs_lbrm,
                            tbs=case.tbs, g=case.g)
        payload = rng.integers(0, 256, case.tbs // 8, dtype=np.uint8).tobytes()
        seg, words, _, coded = model_job.encode_job(job, payload)
        lengths = params.block_lengths(case.g, seg.c, case.qm, case.layers)
        k0 = params.start_position(seg, case.rv)
        in_offset = case.in_offset if case.in_offset >= 0 else int(rng.integers(0, 64))
        out_offset = case.out_offset if case.out_offset >= 0 else int(rng.integers(0, 64))
        refused = case.end_status != ST_OK
        lines.append(
            f"job {index} {case.name} {job.bg2} {case.rv} {case.qm} {case.layers} {case.lbrm} "
            f"{case.tbs_lbrm} {case.tbs} {case.g} {index * REGION + in_offset} "
            f"{index * REGION + OUT_REGION + out_offset} {len(payload_bytes)} {len(expect_bytes)} "
            f"{len(coded)} {case.kill_cycle} {case.err_read} {case.err_write} {case.end_status} "
            f"{seg.c} {0 if refused else seg.c} {case.phase}")
        payload_bytes.extend(payload)
        expect_bytes.extend(coded)
        if refused:
            continue
        zc_a, zc_j = zc_factors(seg.zc)
        assert zc_a << zc_j == seg.zc
        cols = code.COLS[case.bg]
        for r, word in enumerate(words):
            check = encoder.encode_block(model_job.segment_payload(
                model_job.unpack_bits(payload, case.tbs), seg)[r], case.bg, seg.zc)
            assert np.array_equal(check, word)
            lines.append(
                f"blk {seg.zc} {seg.set_idx} {zc_a} {zc_j} {seg.kprime} {seg.k} {seg.n} "
                f"{seg.ncb} {k0} {lengths[r]} {case.qm} {int(seg.c == 1)} "
                f"{int(seg.tb_crc == '24A')} {r} {seg.c} {len(cw_words)}")
            cw_words.extend(column_words(word, seg.zc, cols))

    (out / "encpath_cases.txt").write_text("\n".join(lines) + "\n")
    (out / "encpath_payload.hex").write_text("".join(f"{b:02x}\n" for b in payload_bytes))
    (out / "encpath_expect.hex").write_text("".join(f"{b:02x}\n" for b in expect_bytes))
    (out / "encpath_cw.hex").write_text("".join(f"{w:0{LANES // 4}x}\n" for w in cw_words))
    print(f"{len(CASES)} jobs, {len(payload_bytes)} payload bytes, {len(expect_bytes)} coded "
          f"bytes, {len(cw_words)} codeword columns")


if __name__ == "__main__":
    main()
