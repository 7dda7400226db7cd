import sys
import time

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo, nrDLSCHInfo
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

from . import code, crc, decoder, encoder, job as jobmodel, params, ratematch, reference


class Tally:
    def __init__(self):
        self.counts = {}
        self.failures = []

    def expect(self, group, ok, what):
        self.counts[group] = self.counts.get(group, 0) + 1
        if not ok:
            self.failures.append(f"{group}: {what}")

    def summary(self):
        for group, count in self.counts.items():
            bad = sum(f.startswith(group + ":") for f in self.failures)
            print(f"{group:24s} {count:5d} comparisons, {bad} mismatches")
        for failure in self.failures[:40]:
            print("MISMATCH", failure)
        total = sum(self.counts.values())
        if total == 0:
            print("FAIL: no comparisons made")
            return 1
        if self.failures:
            print(f"FAIL: {len(self.failures)} of {total} comparisons mismatched")
            return 1
        print(f"PASS ({total} comparisons)")
        return 0


def blocks_of_every_set():
    """(bg, A) pairs whose lifting sizes cover every set, both base graphs, and C from 1 to 4."""
    cases = [(1, 24), (1, 104), (1, 200), (1, 640), (1, 1000), (1, 2040), (1, 3824), (1, 5000),
             (1, 7728), (1, 8424), (1, 15976), (1, 24000),
             (2, 24), (2, 104), (2, 168), (2, 200), (2, 296), (2, 560), (2, 600), (2, 800), (2, 1200),
             (2, 2000), (2, 3000), (2, 3800), (2, 6000), (2, 9000), (2, 12000)]
    sets = {(bg, params.segment(a, bg).set_idx) for bg, a in cases}
    for bg in (1, 2):
        for a in range(8, 8448, 8):
            key = (bg, params.segment(a, bg).set_idx)
            if key not in sets:
                sets.add(key)
                cases.append((bg, a))
    if len(sets) != 16:
        raise AssertionError(f"lifting-size sets not covered: {sorted(sets)}")
    return cases


def check_crc(tally, rng):
    for name in ("16", "24A", "24B"):
        for length in (1, 7, 8, 24, 100, 3824, 8424):
            bits = rng.integers(0, 2, length)
            ours = crc.attach(bits, name)
            ref = nrCRCEncode(bits, name)[:, 0]
            tally.expect("nrCRCEncode", np.array_equal(ours, ref), f"{name} length {length}")
            tally.expect("crc check", crc.check(ours, name), f"{name} length {length}")


def check_segmentation(tally, rng):
    for bg, a in blocks_of_every_set():
        seg = params.segment(a, bg)
        info = getCBSInfo(seg.b, bg)
        tally.expect("segmentation params",
                     (seg.c, seg.zc, seg.k, seg.f) == (int(info["C"]), int(info["Zc"]), int(info["K"]),
                                                       int(info["F"])), f"bg {bg} A {a}")
        bits = rng.integers(0, 2, a)
        tb = nrCRCEncode(bits, seg.tb_crc)[:, 0]
        ref = nrCodeBlockSegmentLDPC(tb, bg)
        ours = np.stack(jobmodel.segment_payload(bits, seg), axis=1).astype(np.int64)
        ours[seg.kprime:] = -1
        tally.expect("nrCodeBlockSegmentLDPC", np.array_equal(ours, ref), f"bg {bg} A {a}")


def check_encoding(tally, rng):
    for bg, a in blocks_of_every_set():
        seg = params.segment(a, bg)
        blocks = jobmodel.segment_payload(rng.integers(0, 2, a), seg)
        marked = np.stack(blocks, axis=1).astype(np.int64)
        marked[seg.kprime:] = -1
        ref = reference.ldpc_encode(marked, bg, seg.zc)
        group = "nrLDPCEncode" if reference.py3gpp_set_matches(bg, seg.zc) else "py3gpp row encoder"
        for r, info in enumerate(blocks):
            word = encoder.encode_block(info, bg, seg.zc).astype(np.int64)[2 * seg.zc:]
            word[seg.kprime - 2 * seg.zc:seg.k - 2 * seg.zc] = -1
            tally.expect(group, np.array_equal(word, ref[:, r]), f"bg {bg} A {a} Zc {seg.zc} block {r}")


def rate_cases():
    # bg, A, G, rv, Qm: no repetition, repetition, every rv, every Qm, several blocks
    return [(1, 24, 134, 0, 2), (1, 24, 900, 1, 2), (1, 640, 1200, 2, 4), (1, 640, 5000, 3, 2),
            (1, 2040, 3000, 1, 6), (1, 8424, 12000, 3, 8), (1, 15976, 19000, 2, 2), (1, 24000, 40002, 1, 6),
            (2, 24, 3200, 0, 2), (2, 104, 1000, 2, 1), (2, 168, 372, 3, 4), (2, 600, 2400, 1, 8),
            (2, 3000, 5000, 0, 2), (2, 6000, 8000, 3, 4), (2, 9000, 30000, 2, 6),
            # maximum filler on every rv, G not a multiple of 8, the CRC16 and CRC24A limits
            (2, 104, 1001, 0, 1), (2, 104, 1001, 1, 1), (2, 104, 1001, 2, 1), (2, 104, 1001, 3, 1),
            (2, 200, 1234, 2, 2), (2, 200, 1002, 2, 6), (1, 3824, 7650, 0, 2), (1, 3840, 7500, 1, 4)]


def mod_name(qm):
    return reference.MODULATION[qm]


def check_rate_matching(tally, rng):
    for bg, a, g, rv, qm in rate_cases():
        job = jobmodel.Job(bg2=int(bg == 2), tbs=a, g=g, rv=rv, qm=qm)
        payload = rng.integers(0, 256, a // 8, dtype=np.uint8).tobytes()
        seg, words, coded, _ = jobmodel.encode_job(job, payload)
        marked = np.stack([w[2 * seg.zc:] for w in words], axis=1).astype(np.int64)
        marked[seg.kprime - 2 * seg.zc:seg.k - 2 * seg.zc] = -1
        ref = nrRateMatchLDPC(marked, g, rv, mod_name(qm), 1)
        tally.expect("nrRateMatchLDPC", np.array_equal(coded, ref), f"bg {bg} A {a} G {g} rv {rv} Qm {qm}")


def check_rate_recovery(tally, rng):
    for bg, a, g, rv, qm in rate_cases():
        seg = params.segment(a, bg)
        lengths = params.block_lengths(g, seg.c, qm, 1)
        k0 = params.start_position(seg, rv)
        nonfiller = seg.ncb - seg.f
        if any(e > nonfiller and e % nonfiller == 0 for e in lengths):
            continue
        # small values keep every fold below saturation, where the order does not matter
        llrs = rng.integers(-3, 4, g)
        coderate = 0.7 if bg == 1 else 0.2
        if nrDLSCHInfo(a, coderate)["BGN"] != bg:
            # nrRateRecoverLDPC picks the base graph from A and R, and gives BG2 at or below 292 bits
            continue
        ref = nrRateRecoverLDPC(llrs.astype(np.float64), a, coderate, rv, mod_name(qm), 1, seg.c)
        start = 0
        for r, e in enumerate(lengths):
            soft, received = ratematch.accumulate(llrs[start:start + e], seg, k0, qm)
            start += e
            ours = soft[2 * seg.zc:].astype(np.float64)
            fill_start, fill_stop = seg.cb_filler
            ours[fill_start:fill_stop] = np.inf
            tally.expect("nrRateRecoverLDPC", np.array_equal(ours, ref[:, r]),
                         f"bg {bg} A {a} G {g} rv {rv} Qm {qm} block {r}")


def check_limited_buffer(tally, rng):
    # the model against itself: selected bits sit where the inverse puts their LLRs
    for bg, a, tbs_lbrm, rv, qm, g in [(1, 600, 1200, 3, 2, 1368), (1, 15976, 20000, 2, 6, 32004),
                                        (2, 200, 420, 3, 2, 720), (2, 6000, 9000, 1, 4, 10040)]:
        job = jobmodel.Job(bg2=int(bg == 2), tbs=a, g=g, rv=rv, qm=qm, lbrm=1, tbs_lbrm=tbs_lbrm)
        seg = params.segment(a, bg, True, tbs_lbrm)
        expected_ncb = min(seg.n, (3 * tbs_lbrm) // (2 * seg.c))
        tally.expect("limited buffer Ncb", seg.ncb == expected_ncb and seg.ncb < seg.n, f"bg {bg} A {a}")
        payload = rng.integers(0, 256, a // 8, dtype=np.uint8).tobytes()
        seg, words, coded, _ = jobmodel.encode_job(job, payload)
        k0 = params.start_position(seg, rv)
        start = 0
        for r, e in enumerate(params.block_lengths(g, seg.c, qm, 1)):
            positions = ratematch.entry_positions(seg, k0, e, qm)
            ok = np.array_equal(words[r][positions], coded[start:start + e])
            ok &= bool((positions < seg.ncb + 2 * seg.zc).all())
            tally.expect("limited buffer positions", ok, f"bg {bg} A {a} block {r}")
            start += e
        llr = np.where(coded == 0, 40, -40).astype(np.int8).tobytes()
        result = jobmodel.decode_job(job, llr)
        tally.expect("limited buffer decode", result.payload == payload and result.tb_crc_ok, f"bg {bg} A {a}")


def check_harq_combining(tally, rng):
    # two transmissions against the sum of py3gpp's rate recovery, filler stored as +127
    for bg, a, g, rvs, qm in [(2, 104, 500, (0, 2), 2), (2, 200, 900, (3, 1), 4), (2, 104, 1200, (0, 0), 1)]:
        seg = params.segment(a, bg)
        store = jobmodel.HarqStore()
        expected = np.zeros(seg.ncb)
        for number, rv in enumerate(rvs):
            job = jobmodel.Job(bg2=int(bg == 2), tbs=a, g=g, rv=rv, qm=qm, harq=1, harq_first=int(number == 0),
                               harq_pid=7, scale=256)
            llrs = rng.integers(-3, 4, g)
            jobmodel.decode_job(job, llrs.astype(np.int8).tobytes(), harq_store=store)
            ref = nrRateRecoverLDPC(llrs.astype(np.float64), a, 0.2, rv, mod_name(qm), 1, seg.c)[:, 0]
            expected = expected + ref
        expected = np.where(np.isinf(expected), 127, np.clip(expected, -127, 127))
        tally.expect("HARQ combining", np.array_equal(store.read(7, 0, seg.ncb), expected),
                     f"bg {bg} A {a} G {g} rv {rvs} Qm {qm}")


def literal_accumulate(llrs, seg, k0, qm):
    order = ratematch.ring(seg, k0)
    e = len(llrs)
    symbols = e // qm
    soft = np.zeros(seg.n + 2 * seg.zc, dtype=np.int64)
    for window in range(0, symbols, 64):
        for stream in range(qm):
            for symbol in range(window, min(window + 64, symbols)):
                position = order[(stream * symbols + symbol) % len(order)] + 2 * seg.zc
                soft[position] = min(max(soft[position] + llrs[symbol * qm + stream], -127), 127)
    return soft


def check_accumulation(tally, rng):
    for bg, a, e, rv, qm in [(2, 24, 3200, 0, 2), (2, 24, 3204, 1, 6), (2, 104, 5000, 2, 4),
                             (1, 24, 2000, 3, 8), (1, 200, 4001, 1, 1), (2, 168, 2996, 2, 2)]:
        seg = params.segment(a, bg)
        k0 = params.start_position(seg, rv)
        # a biased walk of full-scale values, so the folds hit the rails in the middle
        llrs = np.where(rng.random(e) < 0.7, 31, -31)
        soft, _ = ratematch.accumulate(llrs, seg, k0, qm)
        tally.expect("accumulation order", np.array_equal(soft, literal_accumulate(llrs, seg, k0, qm)),
                     f"bg {bg} A {a} E {e} rv {rv} Qm {qm}")


def check_worked_examples(tally):
    c = jobmodel.front_end([-37], 0x0A0, [64])[0]
    tally.expect("spec examples", c == -23, f"front end gave {c}")
    _, msg, app = decoder.check_node(np.array([40, -3, 5]).reshape(1, 3, 1), np.zeros((1, 3, 1), np.int16),
                                     np.array(2).reshape(1, 1, 1))
    tally.expect("spec examples", msg.ravel().tolist() == [-1, 3, -1], f"messages {msg.ravel()}")
    tally.expect("spec examples", app.ravel().tolist() == [39, 0, 4], f"app {app.ravel()}")

    # +31 on stream 0 and -31 on stream 1 cancel window by window
    seg = params.segment(24, 2)
    llrs = np.tile([31, -31], 1600)
    soft, received = ratematch.accumulate(llrs, seg, 0, 2)
    tally.expect("spec examples", received.sum() == seg.n - seg.f and not soft[received].any(),
                 "window order example")
    positions = ratematch.entry_positions(seg, 0, 3200, 2)
    pass_order = np.zeros_like(soft)
    for t in np.argsort((np.arange(3200) % 2) * 1600 + np.arange(3200) // 2, kind="stable"):
        pass_order[positions[t]] = np.clip(pass_order[positions[t]] + llrs[t], -127, 127)
    tally.expect("spec examples", set(pass_order[received].tolist()) == {-28}, "pass order example")


def check_decoding(tally, rng):
    # both decoders recover clean blocks, and the model stops after one sweep on a loaded codeword
    for bg, a, g in [(1, 640, 1400), (1, 3824, 6000), (2, 296, 800), (2, 1200, 2600)]:
        job = jobmodel.Job(bg2=int(bg == 2), tbs=a, g=g, qm=2, report=1)
        payload_bits = rng.integers(0, 2, a).astype(np.uint8)
        payload = jobmodel.pack_bits(payload_bits)
        seg, words, coded, _ = jobmodel.encode_job(job, payload)
        y = (1.0 - 2.0 * coded) + rng.normal(0.0, 0.5, len(coded))
        llr = np.clip(np.round(y * 32), -128, 127).astype(np.int8).tobytes()
        job.scale = 128
        result = jobmodel.decode_job(job, llr)
        tally.expect("model decode", result.payload == payload and result.tb_crc_ok, f"bg {bg} A {a}")

        soft = np.zeros((seg.n, 1))
        positions = ratematch.entry_positions(seg, 0, g, 2) - 2 * seg.zc
        soft[positions, 0] = 2.0 * y / 0.25
        soft[seg.kprime - 2 * seg.zc:seg.k - 2 * seg.zc] = 1e4
        hard, _ = nrLDPCDecode(soft, bg, 8)
        tally.expect("nrLDPCDecode", np.array_equal(hard[:seg.kprime, 0], words[0][:seg.kprime]), f"bg {bg} A {a}")

        chan = words[0].astype(np.int16)
        chan = np.where(chan == 0, 100, -100)
        chan[seg.kprime:seg.k] = 127
        chan[:2 * seg.zc] = np.where(words[0][:2 * seg.zc] == 0, 0, -100)
        g_code = code.graph(bg, seg.zc)
        layers = decoder.active_layers(bg, g_code.cols - 1, code.layer_order(bg))
        out = decoder.decode(chan, g_code, layers, 2, 8, True)
        tally.expect("model first sweep stop", int(out.iterations[0]) == 1 and bool(out.syndrome_ok[0]),
                     f"bg {bg} A {a} iterations {out.iterations[0]}")


def main():
    start = time.time()
    rng = np.random.default_rng(7)
    tally = Tally()
    print(f"layer order: {code.schedule_source()}")
    for step in (check_crc, check_segmentation, check_encoding, check_rate_matching, check_rate_recovery,
                 check_limited_buffer, check_accumulation, check_harq_combining, check_decoding):
        step(tally, rng)
    check_worked_examples(tally)
    print(f"{time.time() - start:.1f} s")
    return tally.summary()


if __name__ == "__main__":
    sys.exit(main())
