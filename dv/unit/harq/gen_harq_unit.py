#!/usr/bin/env python3
"""HARQ combiner unit cases, expected banks and soft buffers from dv/model."""

import argparse
import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3]))

from dv.model import code, compand, params  # noqa: E402
from dv.model import job as model_job  # noqa: E402

SEED = 11
BEAT = 64

# soft-buffer registers, both multiples of 64 bytes, as offsets inside the memory model window
HARQ_BASE = 0x2_3440
HARQ_STRIDE = 0x1_2AC0
WINDOW = 1 << 22

# stand-in fill time of a block at E = 64,000, from the input-path unit test
FILL_CYCLES_E64000 = 1153


@dataclasses.dataclass
class Block:
    name: str
    seg: object
    slot: int
    pid: int
    r: int = 0
    rv: int = 0
    qm: int = 2
    e: int = 0
    harq: int = 1
    first: int = 1
    stored: str = "random"
    llr: str = "random"
    kill_after: int = -1
    reset_after: int = -1
    error: int = 0
    dep: int = -1
    fill_delay: int = 40
    scale: int = 0x100
    fmt: int = 0


@dataclasses.dataclass
class Scenario:
    name: str
    blocks: list
    lat_min: int = 20
    lat_max: int = 200
    ready_pct: int = 70
    busy_pct: int = 20
    perf: int = 0


def small_seg(bg, zc, kprime, ncb=None):
    """Segmentation of one block built directly, for lifting sizes no payload size reaches."""
    k = code.INFO_COLS[bg] * zc
    n = params.NCB_COLS[bg] * zc
    return params.Segmentation(bg=bg, a=0, tb_crc="16", l_tb=16, b=kprime, c=1, kprime=kprime,
                               payload_per_block=kprime, zc=zc, set_idx=code.set_index(zc),
                               k=k, f=k - kprime, n=n, ncb=n if ncb is None else ncb)


def region_size(block):
    return compand.soft_stride(block.fmt, block.seg.ncb, block.seg.zc)


def region_bytes(block):
    return compand.block_bytes(block.fmt, block.seg.ncb, block.seg.zc)


def region_offset(block):
    return HARQ_BASE + block.pid * HARQ_STRIDE + block.r * region_size(block)


def hex_bytes(values):
    return bytes(np.asarray(values, dtype=np.int64).astype(np.uint8))[::-1].hex() or "0"


def set_code(data, block, position, pattern):
    zc = block.seg.zc
    width = compand.width(block.fmt)
    start = 8 * (position // zc) * compand.column_bytes(block.fmt, zc) + width * (position % zc)
    for bit in range(width):
        index, shift = divmod(start + bit, 8)
        data[index] = (data[index] & ~(1 << shift)) | (((pattern >> bit) & 1) << shift)


def llr_bytes(block, rng):
    if block.llr == "random":
        return rng.integers(-128, 128, block.e, dtype=np.int64)
    if block.llr == "minus":
        return np.full(block.e, -128, dtype=np.int64)
    if block.llr == "plus":
        return np.full(block.e, 127, dtype=np.int64)
    raise ValueError(block.llr)


def stored_values(block, rng):
    ncb = block.seg.ncb
    if block.stored == "random":
        return rng.integers(-127, 128, ncb, dtype=np.int64)
    if block.stored == "saturated":
        values = np.where(rng.integers(0, 2, ncb) == 1, 127, -127)
        if block.fmt == 0:
            # a byte of 0x80 is never written back, but software may leave one in the buffer
            values[rng.integers(0, ncb, 16)] = -128
        return values
    if block.stored == "plus":
        return np.full(ncb, 127, dtype=np.int64)
    if block.stored == "sparse":
        values = np.zeros(ncb, dtype=np.int64)
        values[: ncb // 3] = rng.integers(-20, 21, ncb // 3)
        return values
    raise ValueError(block.stored)


def stored_bytes(block, rng):
    seg = block.seg
    if block.fmt != 0 and block.stored == "random":
        # any bits at all, the unused code and the padding of each column included
        return bytearray(rng.integers(0, 256, region_bytes(block), dtype=np.int64).astype(np.uint8))
    data = bytearray(compand.pack(block.fmt, stored_values(block, rng), seg.ncb, seg.zc))
    if block.fmt != 0 and block.stored == "saturated":
        # codes of -2^(W-1) are never written back, but software may leave one in the buffer
        unused = 1 << (compand.width(block.fmt) - 1)
        for position in rng.integers(0, seg.ncb, 16):
            set_code(data, block, int(position), unused)
    return data


def preload_store(store, block, data):
    start = block.r * region_size(block)
    memory = store.memory.setdefault(block.pid, bytearray())
    if len(memory) < start + len(data):
        memory.extend(bytes(start + len(data) - len(memory)))
    memory[start:start + len(data)] = data


def emit_block(out, index, block, core, bank, store, preload, rng):
    seg = block.seg
    zc = seg.zc
    cols = code.COLS[seg.bg]
    k0 = params.start_position(seg, block.rv)
    llrs = np.maximum(llr_bytes(block, rng), -127)
    gains = np.full(block.e, 64, dtype=np.int64)

    # bank as the input path leaves it
    plain = model_job.Job(bg2=int(seg.bg == 2), rv=block.rv, qm=block.qm, scale=block.scale)
    _, _, _, bank_in, written_in, top_in = model_job.input_path(
        plain, seg, llrs, gains, block.r, block.e, k0, None)

    old = None
    if block.harq:
        if preload:
            old = stored_bytes(block, rng)
            preload_store(store, block, old)
    job = model_job.Job(bg2=int(seg.bg == 2), rv=block.rv, qm=block.qm, scale=block.scale,
                        harq=block.harq, harq_first=block.first, harq_pid=block.pid,
                        harq_format=block.fmt)
    _, _, _, bank_out, written_out, top_out = model_job.input_path(
        job, seg, llrs, gains, block.r, block.e, k0, store)

    in_mask = sum(1 << int(c) for c in np.nonzero(written_in)[0])
    out_mask = sum(1 << int(c) for c in np.nonzero(written_out)[0])
    out.write(f"block {block.name} {block.slot} {core} {bank} {block.harq} {block.first} "
              f"{block.pid} {block.r} {int(seg.bg == 2)} {zc} {seg.ncb} {seg.kprime} {seg.k} "
              f"{region_offset(block)} {top_in} {in_mask:x} {top_out} {out_mask:x} "
              f"{block.kill_after} {block.reset_after} {block.error} {int(preload)} {block.dep} "
              f"{block.fill_delay} {cols} {block.fmt} {region_size(block)} {region_bytes(block)}\n")
    for c in np.nonzero(written_in)[0]:
        out.write(f"col {c} {hex_bytes(bank_in[c * zc:(c + 1) * zc])}\n")
    if block.harq:
        last = (2 * zc + seg.ncb - 1) // zc
        for c in range(2, last + 1):
            out.write(f"exp {c} {hex_bytes(bank_out[c * zc:(c + 1) * zc])}\n")
        if preload:
            write_chunks(out, "old", old)
        write_chunks(out, "new", store.raw(block.pid, block.r, seg.ncb, zc, block.fmt))
    out.write("end\n")


def write_chunks(out, tag, data):
    data = bytes(data)
    for start in range(0, len(data), BEAT):
        out.write(f"{tag} {start // BEAT} {data[start:start + BEAT][::-1].hex()}\n")


def scenarios(lanes, rng):
    z384 = params.segment(8424, 1)
    filler21 = params.segment(7776, 1)
    lbrm = params.segment(600, 1, True, 1200)
    lbrm_odd = params.segment(600, 1, True, 1150)
    bg2_filler = params.segment(104, 2)
    bg2_multi = params.segment(4000, 2)
    zc2 = small_seg(2, 2, 12)
    zc2_bg1 = small_seg(1, 2, 40)
    zc7 = params.segment(24, 2)
    assert z384.zc == 384 and filler21.zc == 384 and lbrm.ncb == 1800 and lbrm.zc == 28
    assert bg2_filler.zc == 20 and bg2_filler.f == 80 and zc7.zc == 7
    assert bg2_multi.c == 2 and bg2_multi.zc <= 384

    small = [
        Scenario("first_and_combine", [
            Block("zc28_first_rv0", lbrm, slot=1, pid=3, rv=0, e=1200, first=1),
            Block("zc28_combine_rv2", lbrm, slot=2, pid=3, rv=2, e=900, first=0, dep=0),
            Block("zc28_first_rv2_empty", lbrm, slot=3, pid=4, rv=2, e=700, first=1),
            Block("zc28_combine_rv3_random", lbrm, slot=4, pid=5, rv=3, e=1000, first=0),
        ]),
        Scenario("limited_buffer_and_filler", [
            Block("lbrm_odd_ncb_rv1", lbrm_odd, slot=1, pid=6, rv=1, e=2000, first=0),
            Block("bg2_max_filler_combine", bg2_filler, slot=2, pid=7, rv=0, e=400, first=0),
            Block("bg2_max_filler_first", bg2_filler, slot=3, pid=8, rv=3, e=333 * 2, first=1),
            Block("zc7_combine_sparse", zc7, slot=4, pid=9, rv=0, e=60, first=0, stored="sparse"),
        ]),
        Scenario("smallest_lifting_size", [
            Block("zc2_bg2_combine", zc2, slot=1, pid=10, rv=0, e=40, first=0),
            Block("zc2_bg2_first_rv2", zc2, slot=2, pid=11, rv=2, e=30, first=1),
            Block("zc2_bg1_combine_saturated", zc2_bg1, slot=3, pid=12, rv=1, e=400, first=0,
                  stored="saturated", llr="minus", scale=0xFFF),
        ]),
        Scenario("back_to_back", [
            Block("b2b_plain", lbrm, slot=1, pid=0, harq=0, e=1000, fill_delay=5),
            Block("b2b_first", lbrm, slot=2, pid=13, rv=1, e=1100, first=1, fill_delay=5),
            Block("b2b_combine", bg2_filler, slot=3, pid=14, rv=2, e=300, first=0, fill_delay=5),
            Block("b2b_plain2", bg2_filler, slot=1, pid=0, harq=0, e=500, fill_delay=5),
            Block("b2b_r1", lbrm_odd, slot=5, pid=15, r=1, rv=0, e=900, first=0, fill_delay=5),
            Block("b2b_r2", lbrm_odd, slot=5, pid=15, r=2, rv=0, e=800, first=1, fill_delay=5),
            Block("b2b_zc2", zc2, slot=6, pid=16, rv=3, e=50, first=0, fill_delay=5),
            Block("b2b_saturated", lbrm, slot=7, pid=17, rv=0, e=5600, first=0,
                  stored="plus", llr="plus", scale=0xFFF, fill_delay=5),
        ], ready_pct=50, busy_pct=40),
        Scenario("kill_mid_pass", [
            Block("kill_combine", lbrm, slot=2, pid=18, rv=0, e=1200, first=0, kill_after=20),
            Block("after_kill", lbrm, slot=3, pid=19, rv=2, e=1200, first=0),
            Block("kill_at_command", lbrm, slot=4, pid=20, rv=1, e=1000, first=0, kill_after=0),
            Block("kill_first", bg2_filler, slot=6, pid=21, rv=0, e=800, first=1, kill_after=9),
            Block("after_kills", bg2_filler, slot=1, pid=22, rv=1, e=800, first=0),
        ]),
        Scenario("reset_mid_pass", [
            Block("reset_combine", lbrm, slot=2, pid=23, rv=0, e=1200, first=0, reset_after=15),
        ]),
        Scenario("after_reset", [
            Block("first_cycle_after_reset", lbrm_odd, slot=1, pid=24, rv=0, e=1300, first=0),
        ]),
        Scenario("bus_errors", [
            Block("read_error", lbrm, slot=3, pid=26, rv=0, e=1200, first=0, error=1),
            Block("after_read_error", lbrm, slot=4, pid=28, rv=0, e=1200, first=0),
            Block("write_error", lbrm, slot=5, pid=30, rv=0, e=1200, first=1, error=1),
            Block("after_write_error", lbrm_odd, slot=6, pid=32, rv=2, e=1200, first=0),
        ]),
    ]
    large = [
        Scenario("zc384", [
            Block("z384_first_rv0", z384, slot=1, pid=1, rv=0, e=30000, first=1),
            Block("z384_combine_rv2", z384, slot=2, pid=1, rv=2, e=24000, first=0, dep=0),
            Block("z384_filler_col21_combine", filler21, slot=3, pid=2, rv=1, e=20000, first=0),
            Block("z384_saturated", z384, slot=4, pid=34, rv=3, e=76032, first=0,
                  stored="saturated", llr="minus", scale=0xFFF),
            Block("bg2_r1_combine", bg2_multi, slot=5, pid=35, r=1, rv=0, e=9000, first=0),
        ]),
        Scenario("zc384_kill", [
            Block("z384_kill_combine", z384, slot=2, pid=36, rv=0, e=26000, first=0,
                  kill_after=10),
            Block("z384_after_kill", z384, slot=3, pid=37, rv=1, e=26000, first=0),
        ]),
        Scenario("zc384_reset", [
            Block("z384_reset_combine", z384, slot=2, pid=38, rv=0, e=26000, first=0,
                  reset_after=20),
        ]),
        Scenario("zc384_after_reset", [
            Block("z384_first_cycle_after_reset", z384, slot=1, pid=39, rv=2, e=26000, first=0),
        ]),
        Scenario("perf_random_bus", [
            Block("perf_first_a", z384, slot=1, pid=40, e=64000, first=1,
                  fill_delay=FILL_CYCLES_E64000),
            Block("perf_first_b", z384, slot=2, pid=41, e=64000, first=1,
                  fill_delay=FILL_CYCLES_E64000),
            Block("perf_combine_a", z384, slot=3, pid=42, rv=2, e=64000, first=0,
                  fill_delay=FILL_CYCLES_E64000),
            Block("perf_combine_b", z384, slot=4, pid=43, rv=2, e=64000, first=0,
                  fill_delay=FILL_CYCLES_E64000),
        ], perf=1),
        Scenario("perf_ready_bus", [
            Block("perf_ready_first_a", z384, slot=1, pid=44, e=64000, first=1,
                  fill_delay=FILL_CYCLES_E64000),
            Block("perf_ready_first_b", z384, slot=2, pid=45, e=64000, first=1,
                  fill_delay=FILL_CYCLES_E64000),
            Block("perf_ready_combine_a", z384, slot=3, pid=46, rv=2, e=64000, first=0,
                  fill_delay=FILL_CYCLES_E64000),
            Block("perf_ready_combine_b", z384, slot=4, pid=47, rv=2, e=64000, first=0,
                  fill_delay=FILL_CYCLES_E64000),
        ], lat_min=40, lat_max=120, ready_pct=100, busy_pct=0, perf=1),
    ]
    # the scenarios above again in each companded format
    for fmt in (1, 2):
        small += [in_format(scenario, fmt) for scenario in small[:8]]
    for fmt in (0, 1, 2):
        small += format_scenarios(fmt)
        large += large_format_scenarios(fmt)

    chosen = small + (large if lanes >= 384 else [])
    for scenario in chosen:
        for block in scenario.blocks:
            assert block.seg.zc <= lanes
            assert region_offset(block) + region_size(block) <= WINDOW
            assert (block.r + 1) * region_size(block) <= HARQ_STRIDE
    return chosen


def in_format(scenario, fmt):
    blocks = [dataclasses.replace(block, name=f"{block.name}_f{fmt}", fmt=fmt)
              for block in scenario.blocks]
    return dataclasses.replace(scenario, name=f"{scenario.name}_f{fmt}", blocks=blocks)


# each lifting size first written, then combined over what the pass wrote and over random bytes
def format_scenarios(fmt):
    lifting = [
        small_seg(2, 2, 12),
        small_seg(2, 3, 24),
        small_seg(2, 5, 40),
        small_seg(2, 7, 56),
        small_seg(1, 15, 300),
    ]
    lifting_blocks = []
    pid = 0
    for seg in lifting:
        first = len(lifting_blocks)
        e = seg.ncb // 2 + 3
        lifting_blocks += [
            Block(f"zc{seg.zc}_first_f{fmt}", seg, slot=1 + pid % 7, pid=pid, rv=0, e=e,
                  first=1, fmt=fmt),
            Block(f"zc{seg.zc}_combine_f{fmt}", seg, slot=1 + (pid + 1) % 7, pid=pid, rv=2,
                  e=e + 11, first=0, dep=first, fmt=fmt),
            Block(f"zc{seg.zc}_combine_random_f{fmt}", seg, slot=1 + (pid + 2) % 7, pid=pid + 1,
                  rv=1, e=e, first=0, fmt=fmt),
        ]
        pid += 2

    # limited buffers whose last column is short, at odd and even lifting sizes
    zc7_lbrm = small_seg(2, 7, 56, ncb=337)
    zc5_lbrm = small_seg(2, 5, 40, ncb=173)
    zc15_lbrm = small_seg(1, 15, 300, ncb=389)
    zc28_lbrm = params.segment(600, 1, True, 1200)
    assert all(seg.ncb % seg.zc for seg in (zc7_lbrm, zc5_lbrm, zc15_lbrm, zc28_lbrm))
    lbrm_blocks = []
    for index, seg in enumerate((zc7_lbrm, zc5_lbrm, zc15_lbrm, zc28_lbrm)):
        first = len(lbrm_blocks)
        pid = 20 + 3 * index
        lbrm_blocks += [
            Block(f"lbrm_zc{seg.zc}_first_f{fmt}", seg, slot=1, pid=pid, rv=0, e=seg.ncb,
                  first=1, fmt=fmt),
            Block(f"lbrm_zc{seg.zc}_combine_rv3_f{fmt}", seg, slot=2, pid=pid, rv=3,
                  e=seg.ncb // 2, first=0, dep=first, fmt=fmt),
            Block(f"lbrm_zc{seg.zc}_r1_random_f{fmt}", seg, slot=3, pid=pid + 1, r=1, rv=2,
                  e=seg.ncb, first=0, fmt=fmt),
            Block(f"lbrm_zc{seg.zc}_r2_saturated_f{fmt}", seg, slot=4, pid=pid + 1, r=2, rv=0,
                  e=2 * seg.ncb, first=0, stored="saturated", llr="minus", scale=0xFFF, fmt=fmt),
        ]
    return [
        Scenario(f"lifting_sizes_f{fmt}", lifting_blocks),
        Scenario(f"limited_buffer_short_column_f{fmt}", lbrm_blocks, ready_pct=50, busy_pct=40),
    ]


def large_format_scenarios(fmt):
    z384 = params.segment(8424, 1)
    z384_lbrm = params.segment(8424, 1, True, 14000)
    z64 = small_seg(1, 64, 1300)
    z64_lbrm = small_seg(2, 64, 600, ncb=1999)
    assert z384_lbrm.zc == 384 and z384_lbrm.ncb % 384
    blocks = [
        Block(f"z64_first_f{fmt}", z64, slot=1, pid=1, rv=0, e=3000, first=1, fmt=fmt),
        Block(f"z64_combine_f{fmt}", z64, slot=2, pid=1, rv=2, e=2500, first=0, dep=0, fmt=fmt),
        Block(f"z64_combine_random_f{fmt}", z64, slot=3, pid=2, rv=1, e=4000, first=0, fmt=fmt),
        Block(f"z64_lbrm_first_f{fmt}", z64_lbrm, slot=4, pid=3, rv=0, e=2100, first=1, fmt=fmt),
        Block(f"z64_lbrm_combine_f{fmt}", z64_lbrm, slot=5, pid=3, rv=2, e=1500, first=0, dep=3,
              fmt=fmt),
        Block(f"z384_first_f{fmt}", z384, slot=6, pid=4, rv=0, e=26000, first=1, fmt=fmt),
        Block(f"z384_combine_f{fmt}", z384, slot=7, pid=4, rv=2, e=24000, first=0, dep=5,
              fmt=fmt),
        Block(f"z384_combine_random_f{fmt}", z384, slot=1, pid=5, rv=3, e=20000, first=0,
              fmt=fmt),
        Block(f"z384_saturated_f{fmt}", z384, slot=2, pid=6, rv=1, e=30000, first=0,
              stored="saturated", llr="minus", scale=0xFFF, fmt=fmt),
        Block(f"z384_lbrm_r1_f{fmt}", z384_lbrm, slot=3, pid=7, r=1, rv=2, e=15000, first=0,
              fmt=fmt),
        Block(f"z384_lbrm_r1_first_f{fmt}", z384_lbrm, slot=4, pid=8, r=1, rv=0, e=15000,
              first=1, fmt=fmt),
    ]
    return [Scenario(f"formats_zc64_zc384_f{fmt}", blocks, ready_pct=60, busy_pct=30)]


def write(path, lanes, rng):
    with open(path, "w") as out:
        out.write(f"registers {HARQ_BASE} {HARQ_STRIDE}\n")
        for scenario in scenarios(lanes, rng):
            store = model_job.HarqStore()
            out.write(f"scenario {scenario.name} {scenario.lat_min} {scenario.lat_max} "
                      f"{scenario.ready_pct} {scenario.busy_pct} {scenario.perf}\n")
            bank_cycle = 0
            for index, block in enumerate(scenario.blocks):
                core, bank = bank_cycle % 2, (bank_cycle // 2) % 2
                bank_cycle += 1
                preload = block.harq and not block.first and block.dep < 0
                emit_block(out, index, block, core, bank, store, preload, rng)
            out.write("end_scenario\n")
        out.write("finish\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for lanes in (32, 384):
        write(out / f"harq_l{lanes}.cases", lanes, np.random.default_rng(SEED))


if __name__ == "__main__":
    main()
