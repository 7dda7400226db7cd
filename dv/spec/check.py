import argparse
import sys
import time

import numpy as np

from dv.model import code as model_code
from dv.model import decoder as model_decoder
from dv.model import encoder as model_encoder
from dv.model import job as model_job
from dv.model import params as model_params

from . import numerics as spec

SEED = 20261220
SHOWN = 12


class Tally:
    def __init__(self):
        self.counts = {}
        self.bad = {}
        self.cases = []

    def compare(self, group, spec_value, model_value, describe):
        """Element-wise comparison; describe(i) names the input of mismatch i."""
        spec_value = np.asarray(spec_value)
        model_value = np.asarray(model_value)
        if spec_value.shape != model_value.shape:
            self.counts[group] = self.counts.get(group, 0) + 1
            self.bad[group] = self.bad.get(group, 0) + 1
            self.cases.append(f"{group}: {describe(0)} shape spec {spec_value.shape} model {model_value.shape}")
            return
        wrong = np.nonzero((spec_value != model_value).reshape(-1))[0]
        self.counts[group] = self.counts.get(group, 0) + spec_value.size
        self.bad[group] = self.bad.get(group, 0) + wrong.size
        flat_spec = spec_value.reshape(-1)
        flat_model = model_value.reshape(-1)
        for i in wrong[:SHOWN - sum(c.startswith(group + ":") for c in self.cases)]:
            self.cases.append(f"{group}: {describe(int(i))} spec {flat_spec[i]} model {flat_model[i]}")

    def summary(self, elapsed):
        for group, count in self.counts.items():
            print(f"{group:22s} {count:11,d} values, {self.bad[group]} mismatches")
        for case in self.cases:
            print("MISMATCH", case)
        total = sum(self.counts.values())
        wrong = sum(self.bad.values())
        print(f"{elapsed:.1f} s")
        if total == 0:
            print("FAIL: no comparison made")
            return 1
        if wrong:
            print(f"FAIL: {wrong} of {total:,d} values differ from the specification")
            return 1
        print(f"PASS ({total:,d} values)")
        return 0


# stimulus helpers

def crc_attach(bits, kind):
    width = spec.CRC_POLY[kind][0]
    reg = spec.crc_remainder(bits, kind)
    return np.concatenate([bits, [(reg >> (width - 1 - i)) & 1 for i in range(width)]]).astype(np.int64)


def info_blocks(payload, blk):
    tb = crc_attach(payload, "24A" if blk.crc_len == 24 else "16")
    per = blk.kprime - 24 if blk.c > 1 else blk.b
    blocks = []
    for r in range(blk.c):
        part = np.zeros(per, dtype=np.int64)
        chunk = tb[r * per:(r + 1) * per]
        part[:chunk.size] = chunk
        if blk.c > 1:
            part = crc_attach(part, "24B")
        info = np.zeros(blk.k, dtype=np.int64)
        info[:blk.kprime] = part
        blocks.append(info)
    return blocks


def codeword(info, blk):
    # the model's encoder only supplies stimulus, which the specification's parity checks accept
    word = model_encoder.encode_block(info, blk.bg, blk.zc).astype(np.int64)
    bgm = spec.base_graph(blk.bg, blk.set_index)
    lanes = np.arange(blk.zc)
    for row in range(bgm.shape[0]):
        cols = np.nonzero(bgm[row] >= 0)[0]
        where = cols[:, None] * blk.zc + (lanes[None] + bgm[row, cols][:, None] % blk.zc) % blk.zc
        if np.bitwise_xor.reduce(word[where], axis=0).any():
            raise AssertionError(f"stimulus codeword fails check row {row}")
    return word


def transmitted_positions(blk, ncb, rv, qm, e):
    n_index = np.arange(e)
    entry = (n_index % qm) * (e // qm) + n_index // qm
    return spec.entry_positions(blk, ncb, spec.k0(blk.bg, rv, ncb, blk.zc), e)[entry] + 2 * blk.zc


def model_descriptor(d):
    return model_job.Job(
        op=1, bg2=d.get("BG2", 0), rv=d.get("RV", 0), qm=d["QM"], layers=d.get("LAYERS", 1),
        early_term=d.get("EARLY_TERM", 0), retry=d.get("RETRY", 0), csi=d.get("CSI", 0),
        harq=d.get("HARQ", 0), harq_first=d.get("HARQ_FIRST", 0), report=1,
        offset_override=d.get("OFFSET_OVERRIDE", 0), offset=d.get("OFFSET", 0),
        retry_offset_override=d.get("RETRY_OFFSET_OVERRIDE", 0), retry_offset=d.get("RETRY_OFFSET", 0),
        lbrm=d.get("LBRM", 0), tbs_lbrm=d.get("TBS_LBRM", 0), max_iter=d["MAX_ITER"], scale=d["SCALE"],
        harq_pid=d.get("HARQ_PID", 0), tbs=d["TBS"], g=d["G"])


def model_registers(registers):
    return model_job.Registers(
        offset_bg1=registers["OFFSET_BG1"] & 0x1F, retry_offset_bg1=(registers["OFFSET_BG1"] >> 8) & 0x1F,
        offset_bg2=registers["OFFSET_BG2"] & 0x1F, retry_offset_bg2=(registers["OFFSET_BG2"] >> 8) & 0x1F)


# llr front end

def check_front_end(tally, rng):
    x = np.arange(256, dtype=np.uint8).view(np.int8).astype(np.int64)
    raw = np.arange(256, dtype=np.uint8).tobytes()
    scales = np.arange(4096)
    ours = spec.channel_llr(x[None, :], scales[:, None])
    theirs = np.stack([model_job.front_end(model_job.to_signed(raw), s, 64) for s in scales])
    tally.compare("front end", ours, theirs, lambda i: f"x {x[i % 256]} scale {i // 256}")

    # every input byte against every csi byte at the edge scales and every 17th, then random triples
    csi = np.arange(256)
    edges = {0, 1, 2, 63, 64, 65, 127, 128, 129, 255, 256, 257, 2047, 2048, 4094, 4095}
    for s in sorted(edges | set(range(0, 4096, 17))):
        ours = spec.channel_llr(x[:, None], s, csi[None, :])
        theirs = model_job.front_end(model_job.to_signed(raw)[:, None], s, np.maximum(csi, 64)[None, :])
        tally.compare("front end csi", ours, theirs,
                      lambda i, s=s: f"x {x[i // 256]} csi {i % 256} scale {s}")
    draws = 1 << 21
    xs = rng.integers(-128, 128, draws)
    cs = rng.integers(0, 256, draws)
    ss = rng.integers(0, 4096, draws)
    ours = spec.channel_llr(xs, ss, cs)
    theirs = model_job.front_end(model_job.to_signed(xs.astype(np.int8).tobytes()), 1, ss * np.maximum(cs, 64))
    tally.compare("front end csi", ours, theirs, lambda i: f"x {xs[i]} csi {cs[i]} scale {ss[i]}")

    # gain of each llr of the job stream
    for qm in (1, 2, 4, 6, 8):
        symbols = 3 * 256
        csi_bytes = rng.permutation(np.tile(np.arange(256), 3)).astype(np.uint8)
        job = model_job.Job(csi=1, qm=qm, g=symbols * qm)
        ours = np.maximum(csi_bytes.astype(np.int64)[spec.csi_index(np.arange(symbols * qm), qm)], 64)
        tally.compare("csi symbol", ours, model_job.csi_gains(job, csi_bytes.tobytes()),
                      lambda i, qm=qm: f"qm {qm} llr {i}")


# check node

def direct_messages(q, offset):
    """Textbook offset min-sum: each edge gets the minimum and sign product of the other edges."""
    m = np.minimum(np.abs(q), spec.CHANNEL_MAX)
    negative = q < 0
    out = np.zeros_like(q)
    for e in range(q.shape[0]):
        others = np.delete(np.arange(q.shape[0]), e)
        magnitude = np.maximum(m[others].min(axis=0) - offset, 0)
        sign = np.bitwise_xor.reduce(negative[others], axis=0)
        out[e] = np.where(sign, -magnitude, magnitude)
    return out


def compare_layer(tally, group, read, old, offset, name):
    stored, ours_msg, ours_app = spec.layer_update(read, old, offset)
    q = spec.sat(read - old, spec.APP_MAX)
    tally.compare(group + " storage", ours_msg, direct_messages(q, offset), name)
    _, their_msg, their_app = model_decoder.check_node(read[None].astype(np.int16), old[None].astype(np.int16),
                                                        offset)
    tally.compare(group + " message", ours_msg, their_msg[0], name)
    tally.compare(group + " app", ours_app, their_app[0], name)


def check_check_node(tally, rng):
    # every app and old message of one edge against chosen partners, every offset
    app = np.arange(-255, 256)
    old = np.arange(-31, 32)
    partner = np.array([-255, -32, -1, 0, 31])
    a0, r0, a1 = (v.reshape(-1) for v in np.meshgrid(app, old, partner, indexing="ij"))
    read = np.stack([a0, a1])
    prev = np.stack([r0, np.zeros_like(r0)])
    for offset in range(32):
        compare_layer(tally, "pair", read, prev, offset,
                      lambda i, o=offset: f"offset {o} app {read[:, (i or 0) % read.shape[1]]}"
                                          f" old {prev[:, (i or 0) % read.shape[1]]}")

    # triples of Q around zero and around the magnitude limit, every offset
    q = np.concatenate([np.arange(-33, -25), np.arange(-6, 7), np.arange(26, 34)])
    triple = np.stack([v.reshape(-1) for v in np.meshgrid(q, q, q, indexing="ij")])
    zero = np.zeros_like(triple)
    for offset in range(32):
        compare_layer(tally, "triple", triple, zero, offset,
                      lambda i, o=offset: f"offset {o} q {triple[:, (i or 0) % triple.shape[1]]}")

    # random layers of every degree of both base graphs
    for degree in range(3, 20):
        lanes = 4000
        read = rng.integers(-255, 256, (degree, lanes))
        small = rng.random((degree, lanes)) < 0.5
        read[small] = rng.integers(-40, 41, small.sum())
        prev = rng.integers(-31, 32, (degree, lanes))
        offset = int(rng.integers(0, 32))
        compare_layer(tally, "degree", read, prev, offset,
                      lambda i, d=degree, o=offset: f"degree {d} offset {o} lane {(i or 0) % 4000}")

    # worked example of the numerics chapter
    stored, msg, new = spec.layer_update(np.array([[40], [-3], [5]]), np.zeros((3, 1), dtype=np.int64), 2)
    tally.compare("worked example", np.concatenate([msg[:, 0], new[:, 0], [stored[0][0], stored[1][0],
                                                                          stored[2][0]]]),
                  np.array([-1, 3, -1, 39, 0, 4, 1, 3, 1]), lambda i: f"entry {i}")


# block parameters

def check_worked_examples(tally):
    # the restatement against the numbers printed in the numerics chapter
    bg2 = spec.block_params(104, 2)
    bg1 = spec.block_params(600, 1)
    ncb = spec.circular_size(bg1, True, 1200)
    window = spec.block_params(24, 2)
    soft, received = spec.recover(window, window.n, 0, 2, np.tile([31, -31], 1600))
    ours = [int(spec.channel_llr(-37, 0xA0)),
            bg2.crc_len, bg2.b, bg2.c, bg2.kprime, bg2.kb, bg2.zc, bg2.set_index, bg2.k, bg2.f, bg2.n,
            -(-bg2.kprime // bg2.zc), (bg2.k - 1) // bg2.zc,
            bg1.kprime, bg1.zc, bg1.set_index, bg1.f, bg1.n, ncb, spec.k0(1, 3, ncb, bg1.zc),
            window.zc, int(received.sum()), int(np.abs(soft[received]).max())]
    printed = [-23, 16, 120, 1, 120, 6, 20, 2, 200, 80, 1000, 6, 9, 616, 28, 3, 0, 1848, 1800, 1512, 7, 320, 0]
    tally.compare("worked example", ours, printed, lambda i: f"entry {i}")


def check_parameters(tally, rng):
    check_worked_examples(tally)
    sizes = [(bg, a) for bg in (1, 2) for a in range(8, 24001, 8)]
    sizes += [(int(bg), int(a) * 8) for bg, a in zip(rng.integers(1, 3, 600), rng.integers(3000, 160000, 600))]
    ours, theirs, names = [], [], []
    for bg, a in sizes:
        blk = spec.block_params(a, bg)
        seg = model_params.segment(a, bg)
        ours.append((blk.crc_len, blk.b, blk.c, blk.kprime, blk.zc, blk.set_index, blk.k, blk.f, blk.n))
        theirs.append((seg.l_tb, seg.b, seg.c, seg.kprime, seg.zc, seg.set_idx, seg.k, seg.f, seg.n))
        names.append((bg, a))
    tally.compare("segmentation", np.array(ours), np.array(theirs),
                  lambda i: f"bg {names[i // 9][0]} A {names[i // 9][1]} field {i % 9}")

    ours, theirs, names = [], [], []
    for _ in range(3000):
        bg = int(rng.integers(1, 3))
        a = int(rng.integers(1, 4000)) * 8
        tbs_lbrm = int(rng.integers(1, 1 << 20)) if rng.random() < 0.8 else int(rng.integers(1, 1 << 32))
        blk = spec.block_params(a, bg)
        ncb = spec.circular_size(blk, True, tbs_lbrm)
        seg = model_params.segment(a, bg, True, tbs_lbrm)
        rv = int(rng.integers(0, 4))
        ours.append((ncb, spec.k0(bg, rv, ncb, blk.zc)))
        theirs.append((seg.ncb, model_params.start_position(seg, rv)))
        names.append((bg, a, tbs_lbrm, rv))
    tally.compare("ncb and k0", np.array(ours), np.array(theirs), lambda i: f"bg, A, TBS_LBRM, rv {names[i // 2]}")

    for _ in range(3000):
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        layers = int(rng.integers(1, 5))
        c = int(rng.integers(1, 153))
        g = qm * layers * int(rng.integers(c, 40 * c + 2))
        tally.compare("block sizes", spec.block_sizes(g, layers, qm, c), model_params.block_lengths(g, c, qm, layers),
                      lambda i, v=(g, layers, qm, c): f"G, layers, Qm, C {v} block {i}")


# rate recovery, harq and channel bank

def random_block_job(rng, max_zc=64):
    while True:
        bg = int(rng.integers(1, 3))
        a = int(rng.integers(1, 80)) * 8
        blk = spec.block_params(a, bg)
        if blk.zc <= max_zc:
            break
    qm = int(rng.choice([1, 2, 4, 6, 8]))
    layers = int(rng.integers(1, 5))
    d = {"BG2": int(bg == 2), "TBS": a, "QM": qm, "LAYERS": layers, "RV": int(rng.integers(0, 4)),
         "SCALE": int(rng.choice([256, 64, 160, 4095, int(rng.integers(0, 4096))])), "MAX_ITER": 8}
    if rng.random() < 0.3:
        # limited buffers that keep the filler range inside, some just past it
        low = blk.k - 2 * blk.zc + 1
        ncb = int(rng.integers(low, blk.n + 1)) if rng.random() < 0.7 else low + int(rng.integers(0, 3))
        d["LBRM"] = 1
        d["TBS_LBRM"] = -(-ncb * 2 * blk.c // 3)
    ncb = spec.circular_size(blk, d.get("LBRM", 0), d.get("TBS_LBRM", 0))
    nonfiller = ncb - blk.f
    unit = qm * layers
    e = unit * max(1, int(nonfiller * rng.choice([0.2, 0.7, 1.0, 1.5, 3.2, 7.0, 12.0]) // unit))
    d["G"] = e
    return d, blk, ncb


def random_llr_bytes(rng, count):
    kind = rng.integers(0, 4)
    if kind == 0:
        return rng.integers(-128, 128, count).astype(np.int8)
    if kind == 1:
        return rng.choice(np.array([-128, -127, 127, 0, 1, -1], dtype=np.int8), count)
    if kind == 2:
        return np.clip(np.round(rng.normal(0, 20, count)), -128, 127).astype(np.int8)
    return np.where(rng.random(count) < 0.5, 127, -128).astype(np.int8)


def compare_input_path(tally, d, blk, ncb, llr, csi, stored, name):
    """One block through the model's input path against the specification's."""
    job = model_descriptor(d)
    seg = model_params.segment(d["TBS"], blk.bg, d.get("LBRM", 0), d.get("TBS_LBRM", 0))
    k0 = model_params.start_position(seg, d["RV"])
    x = model_job.to_signed(llr.tobytes())
    gains = model_job.csi_gains(job, None if csi is None else csi.tobytes())
    store = model_job.HarqStore()
    if stored is not None:
        store.write(0, 0, stored)
    their_c, their_soft, their_received, their_bank, _, their_top = model_job.input_path(
        job, seg, x, gains, 0, d["G"], k0, store)

    if csi is None:
        c = spec.channel_llr(llr, d["SCALE"])
    else:
        c = spec.channel_llr(llr, d["SCALE"], csi[spec.csi_index(np.arange(d["G"]), d["QM"])])
    tally.compare("channel llr", c, their_c, lambda i: f"{name} llr {i}")
    soft, received = spec.recover(blk, ncb, d["RV"], d["QM"], c)
    cb = slice(2 * blk.zc, 2 * blk.zc + ncb)
    tally.compare("soft value", soft, their_soft[cb], lambda i: f"{name} cb position {i}")
    tally.compare("received", received, their_received[cb], lambda i: f"{name} cb position {i}")
    outside = np.delete(np.asarray(their_soft), np.arange(cb.start, cb.stop))
    tally.compare("soft value outside", np.zeros_like(outside), outside, lambda i: f"{name} position {i}")

    if d.get("HARQ", 0):
        h = np.zeros(ncb, dtype=np.int64) if d.get("HARQ_FIRST", 0) else np.asarray(stored, dtype=np.int64)
        combined = spec.harq_combine(blk, h, soft)
        tally.compare("harq combine", combined, store.read(0, 0, ncb), lambda i: f"{name} cb position {i}")
        bank = spec.channel_bank(blk, ncb, combined)
        top = spec.top_column(blk, ncb, received, h)
    else:
        bank = spec.channel_bank(blk, ncb, soft, received)
        top = spec.top_column(blk, ncb, received)
    tally.compare("channel bank", bank, model_job.channel_view(their_bank, seg), lambda i: f"{name} position {i}")
    order = model_code.layer_order(blk.bg)
    tally.compare("active layers", spec.active_layers(blk.bg, top),
                  len(model_decoder.active_layers(blk.bg, their_top, order)), lambda i: f"{name} top {top}")


def check_rate_recovery(tally, rng):
    # the repetition example of the numerics chapter, then the same block with runs of one sign
    example = {"BG2": 1, "TBS": 24, "QM": 2, "LAYERS": 1, "RV": 0, "SCALE": 256, "MAX_ITER": 8, "G": 3200}
    blk = spec.block_params(24, 2)
    compare_input_path(tally, example, blk, blk.n, np.tile(np.array([31, -31], dtype=np.int8), 1600), None, None,
                       "repetition example")
    for qm in (2, 4, 8):
        runs = np.where(rng.random(3200 // qm) < 0.5, 31, -31)
        d = dict(example, QM=qm, G=3200 // qm * qm)
        llr = np.repeat(runs, qm).astype(np.int8) * np.tile(np.where(np.arange(qm) % 2 == 0, 1, -1), 3200 // qm)
        compare_input_path(tally, d, blk, blk.n, llr.astype(np.int8), None, None, f"repetition qm {qm}")

    for n in range(300):
        d, blk, ncb = random_block_job(rng)
        llr = random_llr_bytes(rng, d["G"])
        csi = None
        if rng.random() < 0.3:
            d["CSI"] = 1
            csi = rng.integers(0, 256, d["G"] // d["QM"]).astype(np.uint8)
        stored = None
        if rng.random() < 0.4:
            d["HARQ"] = 1
            d["HARQ_FIRST"] = int(rng.random() < 0.3)
            stored = rng.integers(-127, 128, ncb)
            if rng.random() < 0.5:
                stored[rng.random(ncb) < 0.7] = 0
            lo, hi = spec.filler_range(blk)
            stored[lo:hi] = spec.FILLER_VALUE
        compare_input_path(tally, d, blk, ncb, llr, csi, stored, f"job {n} {d}")


def check_harq_pairs(tally, rng):
    # every stored value against every single-llr value, one position each
    a = 5600
    blk = spec.block_params(a, 1)
    ncb = blk.n
    h_values, x_values = np.meshgrid(np.arange(-127, 128), np.arange(-31, 32), indexing="ij")
    pairs = h_values.size
    e = ncb - blk.f
    assert pairs <= e
    d = {"BG2": 0, "TBS": a, "QM": 1, "LAYERS": 1, "RV": 0, "SCALE": 256, "MAX_ITER": 8, "G": e,
         "HARQ": 1, "HARQ_FIRST": 0}
    positions = spec.entry_positions(blk, ncb, 0, e)
    llr = np.zeros(e, dtype=np.int8)
    stored = np.zeros(ncb, dtype=np.int64)
    llr[:pairs] = x_values.reshape(-1)
    stored[positions[:pairs]] = h_values.reshape(-1)
    lo, hi = spec.filler_range(blk)
    stored[lo:hi] = spec.FILLER_VALUE
    compare_input_path(tally, d, blk, ncb, llr, None, stored, "harq pairs")


# whole jobs

def noisy_llr(rng, bits, amplitude, sigma):
    y = amplitude * (1 - 2 * bits) + rng.normal(0, sigma, bits.size)
    return np.clip(np.round(y), -128, 127).astype(np.int8)


def compare_job(tally, d, llr, csi, registers, memory, store, name):
    ours = spec.decode_job(d, llr.tobytes(), None if csi is None else csi.tobytes(), registers, memory)
    theirs = model_job.decode_job(model_descriptor(d), llr.tobytes(), None if csi is None else csi.tobytes(),
                                  model_registers(registers), store)
    blk = spec.block_params(d["TBS"], 2 if d.get("BG2", 0) else 1)
    seg = theirs.seg
    for r, block in enumerate(theirs.blocks):
        tally.compare("job bank", ours.banks[r], model_job.channel_view(block.bank, seg),
                      lambda i, r=r: f"{name} block {r} position {i}")
        tally.compare("job hard decisions", ours.blocks[r].bits[:blk.kprime], block.hard[:blk.kprime],
                      lambda i, r=r: f"{name} block {r} bit {i}")
    tally.compare("job report", ours.reports, theirs.reports, lambda i: f"{name} block {i}")
    tally.compare("job payload", np.frombuffer(ours.payload, dtype=np.uint8),
                  np.frombuffer(theirs.payload, dtype=np.uint8), lambda i: f"{name} byte {i}")
    fields = ("tb_crc_ok", "blocks_failed", "iter_max", "iter_total", "retry_used")
    tally.compare("job completion", [int(getattr(ours, f)) for f in fields],
                  [int(getattr(theirs, f)) for f in fields], lambda i: f"{name} {fields[i or 0]}")
    if d.get("HARQ", 0):
        ncb = seg.ncb
        stride = spec.soft_stride(ncb)
        mem = np.frombuffer(bytes(memory[d["HARQ_PID"]]), dtype=np.int8).astype(np.int64)
        for r in range(seg.c):
            tally.compare("job soft buffer", mem[r * stride:r * stride + ncb], store.read(d["HARQ_PID"], r, ncb),
                          lambda i, r=r: f"{name} block {r} cb position {i}")
    return ours


def random_decode_job(rng, bg, zc_limit):
    while True:
        a = int(rng.integers(1, 60)) * 8
        blk = spec.block_params(a, bg)
        if blk.zc <= zc_limit:
            return a, blk


def check_decode(tally, rng, jobs):
    seen = set()
    events = dict.fromkeys(("retried", "retried and failed", "early stop", "ran to the cap",
                            "crc pass, syndrome clear"), 0)
    for n in range(jobs):
        bg = 1 + n % 2
        a, blk = random_decode_job(rng, bg, 16)
        seen.add((bg, blk.zc))
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        layers = int(rng.integers(1, 3))
        registers = {"OFFSET_BG1": int(rng.integers(0, 32)) | int(rng.integers(0, 32)) << 8,
                     "OFFSET_BG2": int(rng.integers(0, 32)) | int(rng.integers(0, 32)) << 8}
        if rng.random() < 0.5:
            registers = spec.REGISTER_DEFAULTS
        d = {"BG2": int(bg == 2), "TBS": a, "QM": qm, "LAYERS": layers, "RV": int(rng.integers(0, 4)),
             "SCALE": int(rng.choice([256, 192, 320])), "EARLY_TERM": int(rng.random() < 0.7),
             "RETRY": int(rng.random() < 0.5), "MAX_ITER": int(rng.choice([1, 2, 3, 5, 8, 12])),
             "OFFSET_OVERRIDE": int(rng.random() < 0.4), "OFFSET": int(rng.choice([0, 1, 2, 3, 5, 31])),
             "RETRY_OFFSET_OVERRIDE": int(rng.random() < 0.4), "RETRY_OFFSET": int(rng.integers(0, 32))}
        if rng.random() < 0.2:
            d["LBRM"] = 1
            d["TBS_LBRM"] = -(-int(rng.integers(blk.k - 2 * blk.zc + 1, blk.n + 1)) * 2 // 3)
        ncb = spec.circular_size(blk, d.get("LBRM", 0), d.get("TBS_LBRM", 0))
        unit = qm * layers
        e = unit * max(1, int((ncb - blk.f) * rng.choice([0.4, 0.8, 1.0, 1.3, 2.5]) // unit))
        d["G"] = e
        payload = rng.integers(0, 2, a)
        word = codeword(info_blocks(payload, blk)[0], blk)
        bits = word[transmitted_positions(blk, ncb, d["RV"], qm, e)]
        pattern = rng.integers(0, 8)
        if pattern == 0:
            llr = np.zeros(e, dtype=np.int8)
        elif pattern == 1:
            llr = np.where(bits == 0, 127, -128).astype(np.int8)
        elif pattern == 2:
            # one wrong-sign saturated llr
            llr = np.where(bits == 0, 127, -128).astype(np.int8)
            flip = int(rng.integers(0, e))
            llr[flip] = -128 if bits[flip] == 0 else 127
        else:
            llr = noisy_llr(rng, bits, float(rng.choice([16, 24, 40])), float(rng.choice([8, 16, 24, 32])))
        csi = None
        if rng.random() < 0.2:
            d["CSI"] = 1
            csi = rng.integers(0, 256, e // qm).astype(np.uint8)
        memory, store = {}, model_job.HarqStore()
        if rng.random() < 0.3:
            d.update(HARQ=1, HARQ_FIRST=1, HARQ_PID=int(rng.integers(0, 65536)))
            compare_job(tally, d, llr, csi, registers, memory, store, f"job {n} first {d}")
            d["HARQ_FIRST"] = 0
            d["RV"] = int(rng.integers(0, 4))
            bits = word[transmitted_positions(blk, ncb, d["RV"], qm, e)]
            llr = noisy_llr(rng, bits, 16.0, 24.0)
        ours = compare_job(tally, d, llr, csi, registers, memory, store, f"job {n} {d}")
        for res in ours.blocks:
            events["retried"] += res.retried
            events["retried and failed"] += res.retried and not res.crc_ok
            events["early stop"] += bool(d["EARLY_TERM"]) and res.iterations < d["MAX_ITER"]
            events["ran to the cap"] += res.iterations == d["MAX_ITER"] and not res.syndrome
            events["crc pass, syndrome clear"] += res.crc_ok and not res.syndrome
    reachable = {(bg, spec.block_params(a, bg).zc) for bg in (1, 2) for a in range(8, 480, 8)}
    missing = {(bg, z) for bg, z in reachable if z <= 16} - seen
    print("decode jobs:", ", ".join(f"{k} {v}" for k, v in events.items()))
    absent = [k for k, v in events.items() if v == 0]
    tally.compare("decode events drawn", len(absent), 0, lambda i: f"never drawn: {absent}")
    tally.compare("lifting sizes decoded", len(missing), 0, lambda i: f"not drawn: {sorted(missing)}")


def check_decoder(tally, rng):
    # the decoder alone at every lifting size up to 16, channel banks made directly
    for bg in (1, 2):
        columns = 68 if bg == 1 else 52
        info = 22 if bg == 1 else 10
        order = model_code.layer_order(bg)
        for zc in [z for z in model_code.lifting_sizes() if z <= 16]:
            for trial in range(3):
                word = model_encoder.encode_block(rng.integers(0, 2, info * zc), bg, zc).astype(np.int64)
                bank = np.clip(np.round((1 - 2 * word) * rng.choice([8, 20, 60])
                                        + rng.normal(0, rng.choice([6, 14, 30]), word.size)), -127, 127)
                bank = bank.astype(np.int64)
                bank[:2 * zc] = 0
                top = int(rng.integers(info + 2, columns))
                bank[(top + 1) * zc:] = 0
                if trial == 2:
                    bank[rng.random(word.size) < 0.1] = 0
                offset = int(rng.choice([0, 1, 2, 3, 7, 31]))
                cap = int(rng.choice([1, 2, 4, 10]))
                early = int(rng.random() < 0.7)
                name = f"bg {bg} zc {zc} top {top} offset {offset} cap {cap} early {early}"
                ours = spec.decode(bg, zc, bank, spec.active_layers(bg, top), offset, cap, early)
                layers = model_decoder.active_layers(bg, top, order)
                theirs = model_decoder.decode(bank, model_code.graph(bg, zc), layers, offset, cap, early)
                tally.compare("decoder hard decisions", ours.bits, theirs.hard[0], lambda i, n=name: f"{n} bit {i}")
                tally.compare("decoder status", [ours.iterations, int(ours.syndrome)],
                              [int(theirs.iterations[0]), int(theirs.syndrome_ok[0])],
                              lambda i, n=name: f"{n} {('iterations', 'syndrome')[i]}")


def check_decode_multiblock(tally, rng):
    for bg, a in ((2, 4000), (1, 8800)):
        blk = spec.block_params(a, bg)
        d = {"BG2": int(bg == 2), "TBS": a, "QM": 2, "LAYERS": 1, "RV": 0, "SCALE": 256, "EARLY_TERM": 1,
             "RETRY": 1, "MAX_ITER": 6}
        lengths = spec.block_sizes(blk.c * (blk.n - blk.f), 1, 2, blk.c)
        d["G"] = sum(lengths)
        payload = rng.integers(0, 2, a)
        llr = []
        for r, info in enumerate(info_blocks(payload, blk)):
            word = codeword(info, blk)
            bits = word[transmitted_positions(blk, blk.n, 0, 2, lengths[r])]
            llr.append(noisy_llr(rng, bits, 24.0, 22.0))
        compare_job(tally, d, np.concatenate(llr), None, spec.REGISTER_DEFAULTS, {}, model_job.HarqStore(),
                    f"bg {bg} A {a}")


def check_soft_buffer_layout(tally, rng):
    # a combining job whose Ncb differs from that of the transmission before it on the process
    a, bg = 600, 1
    blk = spec.block_params(a, bg)
    first = {"BG2": 0, "TBS": a, "QM": 2, "LAYERS": 1, "RV": 0, "SCALE": 256, "EARLY_TERM": 1, "MAX_ITER": 4,
             "HARQ": 1, "HARQ_FIRST": 1, "HARQ_PID": 5, "G": 2 * ((blk.n - blk.f) // 2)}
    second = dict(first, HARQ_FIRST=0, LBRM=1, TBS_LBRM=1200, G=400)
    memory, store = {}, model_job.HarqStore()
    llr = rng.integers(-40, 41, first["G"]).astype(np.int8)
    compare_job(tally, first, llr, None, spec.REGISTER_DEFAULTS, memory, store, f"first transmission {first}")
    llr = rng.integers(-40, 41, second["G"]).astype(np.int8)
    compare_job(tally, second, llr, None, spec.REGISTER_DEFAULTS, memory, store, f"combination {second}")


GROUPS = {
    "front_end": check_front_end,
    "check_node": check_check_node,
    "parameters": check_parameters,
    "rate_recovery": check_rate_recovery,
    "harq_pairs": check_harq_pairs,
    "decoder": check_decoder,
    "decode": lambda tally, rng: check_decode(tally, rng, 90),
    "decode_multiblock": check_decode_multiblock,
    "soft_buffer_layout": check_soft_buffer_layout,
}
DEFAULT = [g for g in GROUPS if g != "soft_buffer_layout"]


def main():
    parser = argparse.ArgumentParser(description="model against the numerics chapter")
    parser.add_argument("--group", action="append", choices=sorted(GROUPS))
    args = parser.parse_args()
    start = time.time()
    tally = Tally()
    print(f"layer order: {model_code.schedule_source()}")
    for name in args.group or DEFAULT:
        rng = np.random.default_rng([SEED, list(GROUPS).index(name)])
        GROUPS[name](tally, rng)
    return tally.summary(time.time() - start)


if __name__ == "__main__":
    sys.exit(main())
