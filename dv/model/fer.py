import argparse
import dataclasses
import multiprocessing
import sys
import time

import numpy as np
from py3gpp.nrLDPCDecode import nrLDPCDecode

from . import channel, code, decoder, job as jobmodel, params, ratematch

# bg 1, Zc 64, rate one half, one BPSK symbol per coded bit
CODE = {"bg": 1, "tbs": 1352, "g": 2736}
BLOCKS = 1000
CHUNK = 25
MAX_ITER = 8


def make_job(kind, scale, csi=False, harq=False, first=True, harq_format=0):
    return jobmodel.Job(bg2=int(CODE["bg"] == 2), tbs=CODE["tbs"], g=CODE["g"], qm=1, scale=scale,
                        csi=int(csi), early_term=1, max_iter=MAX_ITER, harq=int(harq), harq_first=int(first),
                        harq_format=harq_format)


def ebn0_to_esn0(ebn0):
    return ebn0 + 10 * np.log10(CODE["tbs"] / CODE["g"])


def reference_decode(y, fade, kind, esn0, seg, positions, algorithm):
    soft = np.zeros((seg.n, 1))
    soft[positions - 2 * seg.zc, 0] = channel.float_llr(y, kind, esn0, 1, fade)
    soft[seg.kprime - 2 * seg.zc:seg.k - 2 * seg.zc, 0] = 1e4
    hard, _ = nrLDPCDecode(soft, CODE["bg"], MAX_ITER, Algorithm=algorithm)
    return hard[:seg.kprime, 0]


def fer_chunk(task):
    decoder_name, kind, ebn0, seed, count, beta, regs, algorithm = task
    rng = np.random.default_rng(seed)
    esn0 = ebn0_to_esn0(ebn0)
    demapper = channel.Demapper(beta)
    job = make_job(kind, demapper.scale(kind), csi=(kind == "fading_csi"))
    seg = params.segment(job.tbs, job.bg)
    positions = ratematch.entry_positions(seg, 0, job.g, 1)
    errors = 0
    for _ in range(count):
        payload = rng.integers(0, 256, job.tbs // 8, dtype=np.uint8).tobytes()
        _, words, coded, _ = jobmodel.encode_job(job, payload)
        y, fade = channel.transmit(coded, kind, esn0, 1, rng)
        if decoder_name == "model":
            result = jobmodel.decode_job(job, demapper.soft_bytes(y, kind),
                                         demapper.csi_bytes(fade) if job.csi else b"", regs)
            errors += result.payload != payload
        else:
            reference = reference_decode(y, fade, kind, esn0, seg, positions, algorithm)
            errors += not np.array_equal(reference, words[0][:seg.kprime])
    return errors


def measure(pool, decoder_name, kind, ebn0, blocks, beta, regs, algorithm, salt):
    # the same seeds at a given point, so both decoders see the same blocks
    tasks = [(decoder_name, kind, ebn0, [salt, int(round(ebn0 * 100)) + 1000, chunk], CHUNK, beta, regs, algorithm)
             for chunk in range(blocks // CHUNK)]
    return sum(pool.map(fer_chunk, tasks)) / blocks


def find_crossing(pool, decoder_name, kind, start, beta, regs, algorithm, salt, step=0.25, probe=200):
    """Probe upward on a 0.25 dB grid, then measure the points either side of FER 0.1 on 1,000 blocks."""
    ebn0 = start
    previous = None
    while True:
        fer = measure(pool, decoder_name, kind, ebn0, probe, beta, regs, algorithm, salt)
        print(f"  {kind:11s} {decoder_name:7s} probe Eb/N0 {ebn0:5.2f} dB  FER {fer:.3f} ({probe} blocks)", flush=True)
        if fer < 0.1:
            if previous is None:
                ebn0 -= 4 * step
                continue
            break
        previous = ebn0
        ebn0 += step
        if ebn0 > start + 8:
            return None, []
    rows = {}
    points = [previous - step, previous, previous + step, previous + 2 * step]
    while points and len(rows) < 10:
        for point in points:
            rows[point] = measure(pool, decoder_name, kind, point, BLOCKS, beta, regs, algorithm, salt)
            print(f"  {kind:11s} {decoder_name:7s} Eb/N0 {point:5.2f} dB  FER {rows[point]:.3f} ({BLOCKS} blocks)",
                  flush=True)
        grid = sorted(rows)
        found = crossing(grid, [rows[x] for x in grid])
        if found is not None:
            return found, [(x, rows[x]) for x in grid]
        # the full count moved the crossing off the probed points, so widen
        points = [grid[0] - step] if rows[grid[0]] < 0.1 else [grid[-1] + step]
    return None, []


def crossing(grid, fers, target=0.1):
    for (x0, f0), (x1, f1) in zip(zip(grid, fers), zip(grid[1:], fers[1:])):
        if f0 >= target > f1 and f1 > 0:
            t = (np.log10(target) - np.log10(f0)) / (np.log10(f1) - np.log10(f0))
            return x0 + t * (x1 - x0)
        if f0 >= target > f1:
            return x0 + (x1 - x0) * (f0 - target) / (f0 - f1)
    return None


def fer_target(pool, beta, regs, algorithm):
    starts = {"awgn": 1.0, "fading_csi": 3.5}
    gaps = {}
    for salt, (kind, start) in enumerate(starts.items()):
        model, _ = find_crossing(pool, "model", kind, start, beta, regs, algorithm, 11 + salt)
        reference, _ = find_crossing(pool, "py3gpp", kind, start, beta, regs, algorithm, 11 + salt)
        if model is None or reference is None:
            print(f"FAIL: {kind}: FER 0.1 not bracketed")
            return 1
        gaps[kind] = model - reference
        print(f"{kind}: FER 0.1 at Eb/N0 {model:.2f} dB (model) and {reference:.2f} dB (py3gpp {algorithm}), "
              f"gap {gaps[kind]:+.2f} dB", flush=True)
    worst = max(gaps.values())
    verdict = "PASS" if worst <= 0.3 else "FAIL"
    print(f"{verdict}: model minus py3gpp at FER 0.1 is at most {worst:+.2f} dB against the 0.3 dB limit")
    return 0 if verdict == "PASS" else 1


HARQ_FORMATS = {0: "8-bit", 1: "6-bit", 2: "4-bit"}
# largest gap of each companded format to the 8-bit crossing, in dB
HARQ_GAP_LIMIT = {1: 0.1, 2: 0.5}
HARQ_GRID = np.arange(-2.0, 3.01, 0.5)
HARQ_REFINE = 0.125


def harq_chunk(task):
    # every format sees the same payloads and noise, drawn as the 8-bit run always drew them
    ebn0, seed, count, beta, regs, formats = task
    rng = np.random.default_rng(seed)
    esn0 = ebn0_to_esn0(ebn0)
    demapper = channel.Demapper(beta)
    scale = demapper.scale("awgn")
    failures = np.zeros((len(formats), 2), dtype=np.int64)
    for _ in range(count):
        payload = rng.integers(0, 256, CODE["tbs"] // 8, dtype=np.uint8).tobytes()
        _, _, coded, _ = jobmodel.encode_job(make_job("awgn", scale), payload)
        received = [demapper.soft_bytes(channel.transmit(coded, "awgn", esn0, 1, rng)[0], "awgn")
                    for _ in range(2)]
        for index, fmt in enumerate(formats):
            store = jobmodel.HarqStore()
            for number, llr in enumerate(received):
                job = make_job("awgn", scale, harq=True, first=number == 0, harq_format=fmt)
                result = jobmodel.decode_job(job, llr, b"", regs, store)
                failures[index, number] += result.payload != payload
    return failures


def harq_point(pool, ebn0, seed, beta, regs, formats):
    tasks = [(ebn0, seed + [chunk], CHUNK, beta, regs, formats) for chunk in range(BLOCKS // CHUNK)]
    rates = np.sum(pool.map(harq_chunk, tasks), axis=0) / BLOCKS
    for index, fmt in enumerate(formats):
        one, two = rates[index]
        print(f"  {HARQ_FORMATS[fmt]}  Eb/N0 {ebn0:5.3f} dB (per transmission)   one transmission FER {one:.3f}   "
              f"two transmissions FER {two:.3f}   {'ok' if two <= one else 'WORSE'}", flush=True)
    return {fmt: tuple(rates[index]) for index, fmt in enumerate(formats)}


def harq_crossings(rows, formats):
    crossings = {}
    for fmt in formats:
        grid = sorted(rows)
        crossings[fmt] = crossing(grid, [rows[x][fmt][1] for x in grid])
    return crossings


def harq_gain(pool, beta, regs):
    formats = sorted(HARQ_FORMATS)
    rows = {}
    for index, ebn0 in enumerate(HARQ_GRID):
        rows[float(ebn0)] = harq_point(pool, ebn0, [21, index], beta, regs, formats)

    # the 0.5 dB grid is refined to 0.125 dB between the two points around each crossing, every
    # format measured at every added point
    coarse = harq_crossings(rows, formats)
    extra = set()
    for fmt, found in coarse.items():
        if found is None:
            continue
        low = max(x for x in HARQ_GRID if x <= found)
        extra.update(float(low + step * HARQ_REFINE) for step in range(1, int(round(0.5 / HARQ_REFINE))))
    extra -= set(rows)
    if extra:
        print(f"refining: {len(extra)} points at {HARQ_REFINE} dB spacing, "
              + ", ".join(f"{x:.3f}" for x in sorted(extra)) + " dB", flush=True)
    for ebn0 in sorted(extra):
        rows[ebn0] = harq_point(pool, ebn0, [22, int(round(ebn0 * 1000)) + 10000], beta, regs, formats)
    crossings = harq_crossings(rows, formats)

    failed = 0
    for fmt in formats:
        worse = [x for x in sorted(rows) if rows[x][fmt][1] > rows[x][fmt][0]]
        name = HARQ_FORMATS[fmt]
        if worse:
            failed += 1
            print(f"FAIL: {name}: two transmissions worse than one at " + ", ".join(f"{x:.3f}" for x in worse) + " dB")
        else:
            print(f"PASS: {name}: two transmissions never worse than one at {len(rows)} points")
    for fmt in formats:
        found = crossings[fmt]
        text = "not bracketed" if found is None else f"{found:.3f} dB"
        print(f"{HARQ_FORMATS[fmt]}: two-transmission FER 0.1 at Eb/N0 {text} "
              f"(coarse grid {'not bracketed' if coarse[fmt] is None else f'{coarse[fmt]:.3f} dB'})")
    for fmt, limit in HARQ_GAP_LIMIT.items():
        name = HARQ_FORMATS[fmt]
        if crossings[fmt] is None or crossings[0] is None:
            failed += 1
            print(f"FAIL: {name}: crossing against 8-bit not measured, FER 0.1 not bracketed")
            continue
        gap = crossings[fmt] - crossings[0]
        verdict = "PASS" if abs(gap) <= limit else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict}: {name} crossing {gap:+.3f} dB from the 8-bit one, limit {limit} dB")
    return 1 if failed else 0


def retry_chunk(task):
    ebn0, seed, count, beta, regs, retry_offsets = task
    rng = np.random.default_rng(seed)
    demapper = channel.Demapper(beta)
    base = make_job("awgn", demapper.scale("awgn"))
    failures = np.zeros(1 + len(retry_offsets), dtype=np.int64)
    lost = np.zeros(len(retry_offsets), dtype=np.int64)
    for _ in range(count):
        payload = rng.integers(0, 256, base.tbs // 8, dtype=np.uint8).tobytes()
        _, _, coded, _ = jobmodel.encode_job(base, payload)
        y, _ = channel.transmit(coded, "awgn", ebn0_to_esn0(ebn0), 1, rng)
        x = demapper.soft_bytes(y, "awgn")
        first_failed = jobmodel.decode_job(base, x, b"", regs).payload != payload
        failures[0] += first_failed
        for index, retry_offset in enumerate(retry_offsets):
            job = dataclasses.replace(base, retry=1, retry_offset_override=1, retry_offset=retry_offset)
            failed = jobmodel.decode_job(job, x, b"", regs).payload != payload
            failures[index + 1] += failed
            lost[index] += failed and not first_failed
    return failures, lost


def retry_effect(pool, beta, regs):
    retry_offsets = [1, 2, 3]
    for index, ebn0 in enumerate((1.5, 1.75, 2.0)):
        tasks = [(ebn0, [41, index, chunk], CHUNK, beta, regs, retry_offsets) for chunk in range(BLOCKS // CHUNK)]
        results = pool.map(retry_chunk, tasks)
        failures = sum(r[0] for r in results) / BLOCKS
        lost = sum(r[1] for r in results)
        print(f"  Eb/N0 {ebn0:4.2f} dB  FER without retry {failures[0]:.3f}  " + "  ".join(
            f"retry offset {o}: FER {failures[i + 1]:.3f} ({lost[i]} good blocks lost)"
            for i, o in enumerate(retry_offsets)), flush=True)
    return 0


def tune_chunk(task):
    kind, bg, tbs, g, esn0, seed, count, betas, offsets = task
    rng = np.random.default_rng(seed)
    seg = params.segment(tbs, bg)
    graph = code.graph(bg, seg.zc)
    positions = ratematch.entry_positions(seg, 0, g, 1)
    job = jobmodel.Job(bg2=int(bg == 2), tbs=tbs, g=g, qm=1)
    words, received = [], []
    for _ in range(count):
        payload = rng.integers(0, 256, tbs // 8, dtype=np.uint8).tobytes()
        _, w, coded, _ = jobmodel.encode_job(job, payload)
        words.append(w[0][:seg.kprime])
        received.append(channel.transmit(coded, kind, esn0, 1, rng))
    top = int(positions.max() // seg.zc)
    layers = decoder.active_layers(bg, top, code.layer_order(bg))
    errors = np.zeros((len(betas), len(offsets), len(offsets)), dtype=np.int64)
    truth = np.array(words)
    for b, beta in enumerate(betas):
        demapper = channel.Demapper(beta)
        scale = demapper.scale(kind)
        banks = np.zeros((count, seg.n + 2 * seg.zc), dtype=np.int16)
        for i, (y, fade) in enumerate(received):
            x = jobmodel.to_signed(demapper.soft_bytes(y, kind))
            gain = np.maximum(np.frombuffer(demapper.csi_bytes(fade), np.uint8).astype(np.int64), 64) \
                if kind == "fading_csi" else 64
            banks[i, positions] = jobmodel.front_end(x, scale, gain)
        banks[:, seg.kprime:seg.k] = 127
        outcomes = [decoder.decode(banks, graph, layers, o, MAX_ITER, True) for o in offsets]
        first_fail = [(out.hard[:, :seg.kprime] != truth).any(axis=1) for out in outcomes]
        for o in range(len(offsets)):
            for r in range(len(offsets)):
                # retry rescues a failed first attempt when the retry offset decodes it
                errors[b, o, r] = (first_fail[o] & first_fail[r]).sum()
    return errors


def tune(pool, chosen, betas=None):
    betas = betas or [0.3125, 0.375, 0.4375, 0.5, 0.5625, 0.625]
    offsets = [0, 1, 2, 3, 4]
    setups = [("awgn", 1, 1352, 2736, ebn0_to_esn0(1.5)), ("fading_csi", 1, 1352, 2736, ebn0_to_esn0(4.3)),
              ("awgn", 2, 600, 1848, -3.3)]
    for kind, bg, tbs, g, esn0 in setups:
        tasks = [(kind, bg, tbs, g, esn0, [31, bg, chunk], 50, betas, offsets) for chunk in range(40)]
        errors = np.sum(pool.map(tune_chunk, tasks), axis=0)
        blocks = 40 * 50
        print(f"{kind} bg {bg} A {tbs} G {g} Es/N0 {esn0:.2f} dB, {blocks} blocks, FER without retry:")
        print("  beta  " + "  ".join(f"offset {o}" for o in offsets))
        for b, beta in enumerate(betas):
            print(f"  {beta:5.3f} " + "  ".join(f"{errors[b, o, o] / blocks:8.3f}" for o in range(len(offsets))))
        b, o = np.unravel_index(np.argmin(np.array([[errors[i, j, j] for j in range(len(offsets))]
                                                    for i in range(len(betas))])), (len(betas), len(offsets)))
        points = [("best", b, o)]
        if chosen[0] in betas and chosen[1] in offsets:
            points.append(("chosen", betas.index(chosen[0]), offsets.index(chosen[1])))
        for label, b, o in points:
            print(f"  {label} beta {betas[b]} offset {offsets[o]}; FER with retry:")
            print("  " + "  ".join(f"retry offset {offsets[r]}: {errors[b, o, r] / blocks:.3f}"
                                   for r in range(len(offsets))))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.fer")
    parser.add_argument("target", choices=["fer", "harq-gain", "tune", "retry"])
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--beta", type=float, default=channel.BETA)
    parser.add_argument("--offset", type=int, default=None)
    parser.add_argument("--betas", type=float, nargs="*", help="beta values for tune")
    parser.add_argument("--algorithm", default="Layered belief propagation",
                        help="nrLDPCDecode algorithm; the default is py3gpp's own default")
    args = parser.parse_args(argv)
    regs = jobmodel.Registers()
    if args.offset is not None:
        regs.offset_bg1 = regs.offset_bg2 = args.offset
    seg = params.segment(CODE["tbs"], CODE["bg"])
    print(f"code: bg {CODE['bg']}, A {CODE['tbs']}, K' {seg.kprime}, Zc {seg.zc}, E {CODE['g']}, BPSK, "
          f"rate {CODE['tbs'] / CODE['g']:.3f}; {MAX_ITER} iterations; {BLOCKS} blocks per point; "
          f"beta {args.beta}, scale {channel.Demapper(args.beta).scale('awgn')}; offset {regs.offset_bg1}; "
          f"layer order {code.schedule_source()}")
    start = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        rc = {"fer": lambda: fer_target(pool, args.beta, regs, args.algorithm), "harq-gain": lambda: harq_gain(pool, args.beta, regs),
              "tune": lambda: tune(pool, (args.beta, regs.offset_bg1), args.betas) or 0,
              "retry": lambda: retry_effect(pool, args.beta, regs)}[args.target]()
    print(f"{time.time() - start:.0f} s")
    return rc


if __name__ == "__main__":
    sys.exit(main())
