import argparse
import copy
import dataclasses
import pathlib
import sys

import numpy as np

from . import channel, code, compand, encoder, job as jobmodel, params, ratematch, reference, vecio

# HARQ_STRIDE of the HARQ tests
HARQ_STRIDE = 0x1A9C0
BASE_SEED = {"cases": 1, "bulk": 1000, "harq": 2000, "encode": 3000, "tput": 4000, "findings": 5000}


def model_rate_match(seg, job):
    def run(coded, _seg):
        lengths = params.block_lengths(job.g, seg.c, job.qm, job.layers)
        k0 = params.start_position(seg, job.rv)
        out = []
        for r in range(seg.c):
            word = np.zeros(seg.n + 2 * seg.zc, dtype=np.uint8)
            word[2 * seg.zc:] = np.where(coded[:, r] < 0, 0, coded[:, r])
            out.append(ratematch.select(word, seg, k0, lengths[r], job.qm))
        return np.concatenate(out)
    return run


class VectorSet:
    def __init__(self, outdir, command, seed, regs):
        self.outdir = pathlib.Path(outdir)
        self.command = command
        self.seed = seed
        self.regs = regs
        self.files = {}
        self.harq = {}
        self.tags = {}

    def _lines(self, name):
        if name not in self.files:
            self.files[name] = [vecio.header(self.command, self.seed)]
            if name.endswith(".vec"):
                self.files[name].append(vecio.defaults_line(self.regs))
        return self.files[name]

    def _tag(self, name):
        self.tags[name] = self.tags.get(name, 0) + 1
        return self.tags[name]

    def rng(self, salt):
        return np.random.default_rng([self.seed, salt])

    def payload(self, job, rng):
        return rng.integers(0, 256, job.tbs // 8, dtype=np.uint8).tobytes()

    def coded_bits(self, job, payload):
        seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
        bits = reference.transmit_bits(jobmodel.unpack_bits(payload, job.tbs), job,
                                       model_rate_match(seg, job))
        _, _, model_bits, _ = jobmodel.encode_job(job, payload)
        if not np.array_equal(bits, model_bits):
            raise AssertionError(f"py3gpp and model coded bits differ for {job}")
        return bits

    def llrs(self, job, payload, kind, snr, rng, beta=channel.BETA):
        bits = self.coded_bits(job, payload)
        y, fade = channel.transmit(bits, kind, snr, job.qm, rng)
        demapper = channel.Demapper(beta)
        job.scale = demapper.scale(kind)
        csi = demapper.csi_bytes(fade) if job.csi else b""
        return demapper.soft_bytes(y, kind), csi

    def decode(self, vec, job, llr, csi=b"", blk=None, rr=None, harq_store=None):
        job = copy.copy(job)
        job.op = 1
        job.tag = self._tag(vec)
        store = harq_store if harq_store is not None else self.harq.setdefault(vec, jobmodel.HarqStore())
        result = jobmodel.decode_job(job, llr, csi, self.regs, store)
        self._lines(vec).extend(vecio.job_lines(job, llr, csi, result.payload, result.reports,
                                                vecio.decode_cpl(result)))
        offset, retry_offset = self.regs.offsets(job)
        for block in result.blocks:
            if blk:
                self._lines(blk).extend(vecio.block_lines(job, result.seg, block, offset, retry_offset))
            if rr:
                self._lines(rr).extend(vecio.rr_lines(job, result.seg, block, llr, csi))
        return result

    def channel_decode(self, vec, job, kind, snr, salt, beta=channel.BETA, blk=None, rr=None, payload=None):
        rng = self.rng(salt)
        payload = payload if payload is not None else self.payload(job, rng)
        llr, csi = self.llrs(job, payload, kind, snr, rng, beta)
        return self.decode(vec, job, llr, csi, blk, rr), payload

    def encode(self, vec, job, salt, payload=None):
        job = copy.copy(job)
        job.op = 2
        job.tag = self._tag(vec)
        payload = payload if payload is not None else self.payload(job, self.rng(salt))
        seg, _, coded, packed = jobmodel.encode_job(job, payload)
        if not job.lbrm and job.layers == 1:
            ref = reference.transmit_bits(jobmodel.unpack_bits(payload, job.tbs), job)
            if not np.array_equal(ref, coded):
                raise AssertionError(f"py3gpp and model coded bits differ for {job}")
        self._lines(vec).extend(vecio.job_lines(job, payload, b"", packed, [], vecio.encode_cpl(seg)))

    def refused(self, vec, job, data, csi=b""):
        """A job that completes unsupported: its input and record, and nothing written."""
        job = copy.copy(job)
        job.tag = self._tag(vec)
        self._lines(vec).extend(vecio.job_lines(job, data, csi, b"", [],
                                                vecio.unsupported_cpl(jobmodel.STATUS_UNSUPPORTED)))

    def write(self):
        self.outdir.mkdir(parents=True, exist_ok=True)
        for name, lines in sorted(self.files.items()):
            (self.outdir / name).write_text("\n".join(lines) + "\n")
            print(f"wrote {self.outdir / name} ({sum(len(l) + 1 for l in lines)} bytes)")


def g_for(job, rate):
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    unit = job.qm * job.layers * seg.c
    return max(unit, int(round(seg.b / rate / unit)) * unit)


def sized(job, rate):
    job.g = g_for(job, rate)
    return job


def whole_columns(job, columns):
    # received region ending on a column boundary, so no lane of a received column reads zero
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    return (columns - 2) * seg.zc - seg.f


def zero_punctured(vs, job, salt):
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    bits = jobmodel.unpack_bits(vs.payload(job, vs.rng(salt)), job.tbs).copy()
    bits[:2 * seg.zc] = 0
    return jobmodel.pack_bits(bits)


def saturated_llrs(job, payload, vs, rng, flips):
    bits = vs.coded_bits(job, payload)
    x = np.where(bits == 0, 127, -127).astype(np.int64)
    wrong = rng.random(len(bits)) < flips
    x[wrong] = -x[wrong]
    x[(x < 0) & (rng.random(len(bits)) < 0.5)] = -128
    job.scale = 0x800
    return x.astype(np.int8).tobytes()


def stream_pattern_llrs(job, values):
    x = np.tile(np.asarray(values, dtype=np.int64), job.g // len(values))
    return x.astype(np.int8).tobytes()


def find_short_next(vs, base, kind, snrs, salt0, tries=400):
    """A noisy block that stops early in sweep 2 or later before a shorter layer."""
    order = code.layer_order(base.bg)
    for attempt in range(tries):
        rng = vs.rng(salt0 + attempt)
        job = copy.copy(base)
        payload = vs.payload(job, rng)
        llr, csi = vs.llrs(job, payload, kind, snrs[attempt % len(snrs)], rng)
        result = jobmodel.decode_job(job, llr, csi, vs.regs, jobmodel.HarqStore())
        block = result.blocks[0]
        if not block.syndrome_ok or block.iterations < 2 or block.retried:
            continue
        seg = result.seg
        g = code.graph(job.bg, seg.zc)
        layers = block.layers
        stop = _stop_layer(job, vs.regs, block, g, layers)
        if stop is None:
            continue
        following = layers[(layers.index(stop) + 1) % len(layers)]
        if g.degree[following] < g.degree[stop] and stop != layers[-1]:
            return job, llr, csi
    raise RuntimeError("no early-termination case before a shorter layer found")


def find_retry_rescue(vs, bases, kind, snrs, salt0, tries=300):
    """A block whose first attempt fails and whose retry passes syndrome and CRC."""
    for number, base in enumerate(bases):
        for attempt in range(tries):
            rng = vs.rng(salt0 + 1000 * number + attempt)
            job = copy.copy(base)
            payload = vs.payload(job, rng)
            llr, csi = vs.llrs(job, payload, kind, snrs[attempt % len(snrs)], rng)
            block = jobmodel.decode_job(job, llr, csi, vs.regs, jobmodel.HarqStore()).blocks[0]
            if block.retried and block.syndrome_ok and block.crc_ok:
                return job, llr, csi
    raise RuntimeError("no block rescued by retry found")


def _stop_layer(job, regs, block, g, layers, retry=False):
    from . import decoder
    offset, retry_offset = regs.offsets(job)
    if retry:
        offset = retry_offset
    chan = jobmodel.channel_view(block.bank, params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm))
    out = decoder.decode(chan, g, layers, offset, job.max_iter, True)
    return int(out.stop_layer[0]) if out.stop_layer[0] >= 0 else None


def build_cases(vs):
    J = jobmodel.Job
    small = "lanes32.vec"
    sblk, srr = "lanes32.blk", "lanes32.rr"

    # smallest lifting size
    vs.channel_decode(small, sized(J(tbs=24, qm=2, report=1), 0.3), "awgn", 1.0, 1, blk=sblk, rr=srr)
    noiseless = sized(J(tbs=24, qm=2, report=1, early_term=1), 0.2)
    vs.channel_decode(small, noiseless, "noiseless", 0, 2, blk=sblk, rr=srr,
                      payload=zero_punctured(vs, noiseless, 2))

    # all-filler columns and maximum filler at Zc 20 and 32
    vs.channel_decode(small, sized(J(tbs=104, bg2=1, qm=2, report=1), 0.4), "awgn", 0.0, 3, blk=sblk, rr=srr)
    vs.channel_decode(small, sized(J(tbs=168, bg2=1, qm=4, report=1), 0.5), "awgn", 2.0, 4, blk=sblk, rr=srr)

    # repetition with mixed signs, +31 on stream 0 and -31 on stream 1
    rep = J(tbs=24, bg2=1, qm=2, g=3200, report=1, scale=63)
    vs.decode(small, rep, stream_pattern_llrs(rep, [127, -127]), blk=sblk, rr=srr)
    rep4 = J(tbs=24, bg2=1, qm=4, g=3200, report=1, scale=63, rv=1)
    vs.decode(small, rep4, stream_pattern_llrs(rep4, [127, -127, -127, 127, 127, 127, -127, -127]),
              blk=sblk, rr=srr)
    for salt, (rv, g, qm) in enumerate([(0, 3202, 2), (2, 2900, 2), (3, 4100, 4), (1, 1870, 2)]):
        job = J(tbs=24, bg2=1, qm=qm, g=g - g % qm, rv=rv, report=1)
        vs.channel_decode(small, job, "awgn", -6.0, 10 + salt, blk=sblk, rr=srr)

    # all-saturated input, including -128
    sat = sized(J(tbs=200, qm=2, report=1), 0.1)
    rng = vs.rng(20)
    payload = vs.payload(sat, rng)
    vs.decode(small, sat, saturated_llrs(sat, payload, vs, rng, 0.03), blk=sblk, rr=srr)

    # noiseless stop after the first sweep, and a stop before a shorter layer
    # the punctured columns read as zero, so only a block whose punctured bits are zero keeps
    # every hard decision through the first sweep
    first_sweep = J(tbs=480, qm=2, report=1, max_iter=20)
    first_sweep.g = whole_columns(first_sweep, 45)
    vs.channel_decode(small, first_sweep, "noiseless", 0, 21, blk=sblk, rr=srr,
                      payload=zero_punctured(vs, first_sweep, 21))
    vs.channel_decode(small, first_sweep, "noiseless", 0, 22, blk=sblk, rr=srr)
    first_sweep2 = sized(J(tbs=200, bg2=1, qm=4, report=1, max_iter=20), 0.3)
    vs.channel_decode(small, first_sweep2, "noiseless", 0, 23, blk=sblk, rr=srr,
                      payload=zero_punctured(vs, first_sweep2, 23))
    short = sized(J(tbs=560, qm=2, report=1, max_iter=20), 0.6)
    job, llr, csi = find_short_next(vs, short, "awgn", [1.6, 1.9, 2.2], 1000)
    vs.decode(small, job, llr, csi, blk=sblk, rr=srr)
    short2 = sized(J(tbs=200, bg2=1, qm=2, report=1, max_iter=20), 0.4)
    job, llr, csi = find_short_next(vs, short2, "awgn", [0.0, 0.5, 1.0], 2000)
    vs.decode(small, job, llr, csi, blk=sblk, rr=srr)

    # csi mode and fading without csi
    vs.channel_decode(small, sized(J(tbs=400, qm=2, csi=1, report=1), 0.4), "fading_csi", 5.0, 30,
                      blk=sblk, rr=srr)
    vs.channel_decode(small, sized(J(tbs=160, bg2=1, qm=4, csi=1, report=1, rv=1), 0.3), "fading_csi",
                      4.0, 31, blk=sblk, rr=srr)
    vs.channel_decode(small, sized(J(tbs=400, qm=2, report=1), 0.4), "fading_nocsi", 6.0, 32,
                      blk=sblk, rr=srr)

    # limited buffer
    for salt, rv in enumerate(range(4)):
        job = sized(J(tbs=600, qm=2, lbrm=1, tbs_lbrm=1200, rv=rv, report=1), 0.45)
        vs.channel_decode(small, job, "awgn", 1.0, 40 + salt, blk=sblk, rr=srr)
    vs.channel_decode(small, sized(J(tbs=200, bg2=1, qm=2, lbrm=1, tbs_lbrm=420, rv=3, report=1), 0.3),
                      "awgn", 0.0, 44, blk=sblk, rr=srr)

    # harq: rv 2 first on an empty buffer, then rv 0; rv 0 twice at low snr
    first = sized(J(tbs=320, qm=2, harq=1, harq_first=1, harq_pid=3, rv=2, report=1, queue=3), 0.5)
    _, payload = vs.channel_decode(small, first, "awgn", 0.0, 50, blk=sblk, rr=srr)
    second = dataclasses.replace(first, harq_first=0, rv=0)
    vs.channel_decode(small, second, "awgn", 0.0, 51, blk=sblk, rr=srr, payload=payload)
    weak = sized(J(tbs=200, bg2=1, qm=2, harq=1, harq_first=1, harq_pid=5, report=1, queue=5), 0.6)
    _, payload = vs.channel_decode(small, weak, "awgn", -1.0, 52, blk=sblk, rr=srr)
    vs.channel_decode(small, dataclasses.replace(weak, harq_first=0), "awgn", -1.0, 53, blk=sblk, rr=srr,
                      payload=payload)

    # retry and offset overrides
    vs.channel_decode(small, sized(J(tbs=480, qm=2, retry=1, report=1), 0.6), "awgn", 0.5, 60,
                      blk=sblk, rr=srr)
    vs.channel_decode(small, sized(J(tbs=480, qm=2, retry=1, report=1, offset_override=1, offset=4,
                                     retry_offset_override=1, retry_offset=0), 0.6), "awgn", 1.0, 61,
                      blk=sblk, rr=srr)
    vs.channel_decode(small, sized(J(tbs=200, bg2=1, qm=2, retry=1, report=1, max_iter=3), 0.5), "awgn",
                      0.5, 62, blk=sblk, rr=srr)

    rescues = [sized(J(tbs=480, qm=2, retry=1, report=1, retry_offset_override=1, retry_offset=o), 0.6)
               for o in (3, 4, 1)]
    job, llr, csi = find_retry_rescue(vs, rescues, "awgn", [0.0, 0.3, 0.6, 0.9], 3000)
    vs.decode(small, job, llr, csi, blk=sblk, rr=srr)
    rescues = [sized(J(tbs=200, bg2=1, qm=2, retry=1, report=1, retry_offset_override=1, retry_offset=o), 0.4)
               for o in (2, 4, 1)]
    job, llr, csi = find_retry_rescue(vs, rescues, "awgn", [-2.0, -1.5, -1.0, -0.5], 6000)
    vs.decode(small, job, llr, csi, blk=sblk, rr=srr)

    # modulation orders, layers and caps
    for salt, (qm, layers, max_iter, early_term) in enumerate(
            [(1, 1, 8, 1), (6, 1, 8, 0), (8, 2, 63, 1), (4, 3, 1, 1), (2, 4, 5, 0)]):
        job = sized(J(tbs=640, qm=qm, layers=layers, max_iter=max_iter, early_term=early_term,
                      report=salt % 2, queue=salt), 0.55)
        vs.channel_decode(small, job, "awgn", 1.5, 70 + salt, blk=sblk, rr=srr)

    # large lifting sizes
    large = "large.vec"
    lblk, lrr = "large.blk", "large.rr"
    vs.channel_decode(large, sized(J(tbs=7728, qm=4, report=1), 0.85), "awgn", 5.0, 100, blk=lblk, rr=lrr)
    vs.channel_decode(large, sized(J(tbs=8000, qm=1, report=1), 0.8), "awgn", 4.0, 101, blk=lblk, rr=lrr)
    vs.channel_decode(large, sized(J(tbs=8424, qm=2, report=1, early_term=0, max_iter=8), 0.85), "awgn",
                      5.0, 102)
    vs.channel_decode(large, sized(J(tbs=15976, qm=6, report=1), 0.85), "awgn", 5.0, 103)
    vs.channel_decode(large, sized(J(tbs=6000, bg2=1, qm=4, report=1, retry=1), 0.6), "awgn", 2.0, 104)

    # encode jobs
    enc = "encode.vec"
    for salt, job in enumerate([
            sized(J(tbs=24, qm=2), 0.3),
            sized(J(tbs=104, bg2=1, qm=2, rv=2), 0.4),
            sized(J(tbs=168, bg2=1, qm=4, rv=3), 0.5),
            sized(J(tbs=600, qm=1, rv=1), 0.5),
            sized(J(tbs=640, qm=6, rv=0), 0.4),
            sized(J(tbs=640, qm=8, layers=2, rv=2), 0.7),
            sized(J(tbs=600, qm=2, lbrm=1, tbs_lbrm=1200, rv=3), 0.45),
            sized(J(tbs=6000, bg2=1, qm=4, rv=1), 0.6),
            sized(J(tbs=15976, qm=6, lbrm=1, tbs_lbrm=20000, rv=2), 0.85),
            J(tbs=24, bg2=1, qm=2, g=3200)]):
        vs.encode(enc, job, 200 + salt)


def random_job(rng, max_zc, index=None):
    # with an index, the base graph, lifting-size set, RV, Qm and each feature take turns, so every
    # one of them appears in a set of 40 jobs or more
    J = jobmodel.Job
    turn = index if index is not None else int(rng.integers(0, 1 << 16))
    bg2 = (turn // 8) % 2 if index is not None else int(rng.integers(0, 2))
    wanted_set = turn % 8
    multi = index is not None and max_zc > 32 and turn % 4 == 0
    top = 4000 if multi else (2000 if max_zc > 32 else 90)
    for attempt in range(400):
        tbs = 8 * int(rng.integers(3, top))
        seg = params.segment(tbs, 2 if bg2 else 1)
        if seg.zc > max_zc or seg.b % seg.c or seg.c > 4:
            continue
        if index is not None and attempt < 300 and (seg.set_idx != wanted_set or (multi and seg.c < 2)):
            continue
        break
    qm = [1, 2, 4, 6, 8][turn % 5] if index is not None else int(rng.choice([1, 2, 4, 6, 8]))
    rv = turn % 4 if index is not None else int(rng.integers(0, 4))
    if index is not None:
        early_term, retry, csi = int(turn % 4 != 3), int(turn % 3 == 0), int(turn % 4 == 1)
    else:
        early_term, retry, csi = int(rng.random() < 0.8), int(rng.random() < 0.3), int(rng.random() < 0.25)
    job = J(tbs=tbs, bg2=bg2, qm=qm, layers=int(rng.integers(1, 5)), rv=rv,
            early_term=early_term, retry=retry, report=int(rng.random() < 0.7),
            max_iter=int(rng.choice([1, 2, 4, 8, 8, 8, 12, 63])), queue=int(rng.integers(0, 8)),
            csi=csi)
    if (index is not None and turn % 5 == 2) or (index is None and rng.random() < 0.2):
        job.lbrm = 1
        job.tbs_lbrm = int(tbs * rng.uniform(0.5, 3.0)) + 8
        # descriptor validation refuses an Ncb that ends inside the filler range
        for _ in range(20):
            limited = params.segment(tbs, job.bg, 1, job.tbs_lbrm)
            if params.descriptor_error(limited, limited.c << 20, 1, 1) is None:
                break
            job.tbs_lbrm = int(tbs * rng.uniform(1.0, 3.0)) + 8
    if rng.random() < 0.2:
        job.offset_override, job.offset = 1, int(rng.integers(0, 6))
    if rng.random() < 0.2:
        job.retry_offset_override, job.retry_offset = 1, int(rng.integers(0, 6))
    repeat = index is not None and turn % 6 == 3
    sized(job, float(rng.uniform(0.06, 0.15) if repeat else rng.uniform(0.08, 0.9)))
    return job


def build_bulk(vs):
    J = jobmodel.Job
    for name, max_zc, count, salt0 in (("random_lanes32", 32, 60, 0), ("random", 384, 40, 1000)):
        rng = vs.rng(salt0)
        for index in range(count):
            job = random_job(rng, max_zc, index)
            kind = "fading_csi" if job.csi else str(rng.choice(["awgn", "awgn", "fading_nocsi"]))
            rate = params.segment(job.tbs, job.bg).b / job.g
            snr = float(10 * np.log10(max(rate, 0.05)) + rng.uniform(0.0, 6.0) + (5 if "fading" in kind else 0))
            if rng.random() < 0.2:
                job.harq, job.harq_first, job.harq_pid = 1, 1, index
                snr -= 2.0
            seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
            if seg.c > 1 and index % 8 == 0 and not job.csi and not job.harq:
                # block fading: the first block is received 8 dB below the rest, so it fails and is
                # retried while the later blocks stop early on the other core
                job.early_term, job.retry, job.max_iter = 1, 1, max(job.max_iter, 8)
                block_rng = vs.rng(salt0 + 7000 + index)
                payload = vs.payload(job, block_rng)
                weak, _ = vs.llrs(job, payload, kind, snr - 5.0, block_rng)
                strong, _ = vs.llrs(job, payload, kind, snr + 3.0, block_rng)
                first = params.block_lengths(job.g, seg.c, job.qm, job.layers)[0]
                vs.decode(f"{name}.vec", job, weak[:first] + strong[first:], blk=f"{name}.blk",
                          rr=f"{name}.rr")
                continue
            _, payload = vs.channel_decode(f"{name}.vec", job, kind, snr, salt0 + 1 + index,
                                           blk=f"{name}.blk", rr=f"{name}.rr")
            if job.harq:
                again = dataclasses.replace(job, harq_first=0, rv=int(rng.integers(0, 4)))
                vs.channel_decode(f"{name}.vec", again, kind, snr, salt0 + 5000 + index,
                                  blk=f"{name}.blk", rr=f"{name}.rr", payload=payload)
        rng = vs.rng(salt0 + 500)
        for index in range(count // 2):
            vs.encode(f"{name}_encode.vec", random_job(rng, max_zc), salt0 + 600 + index)

    # multi-block jobs, C of 2 to 4 on both base graphs
    for salt, (tbs, bg2, qm, rate) in enumerate([(15976, 0, 6, 0.85), (24000, 0, 8, 0.9), (32000, 0, 8, 0.9),
                                                  (6000, 1, 4, 0.6), (9000, 1, 6, 0.7), (12000, 1, 8, 0.8)]):
        job = sized(J(tbs=tbs, bg2=bg2, qm=qm, report=1, retry=1, queue=salt), rate)
        vs.channel_decode("multiblock.vec", job, "awgn", 6.0, 3000 + salt, blk="multiblock.blk",
                          rr="multiblock.rr")
        vs.encode("multiblock_encode.vec", job, 3100 + salt)
    harq = sized(J(tbs=9000, bg2=1, qm=4, report=1, harq=1, harq_first=1, harq_pid=9, queue=2), 0.9)
    _, payload = vs.channel_decode("multiblock.vec", harq, "awgn", 3.0, 3200, blk="multiblock.blk")
    vs.channel_decode("multiblock.vec", dataclasses.replace(harq, harq_first=0, rv=2), "awgn", 3.0, 3201,
                      blk="multiblock.blk", payload=payload)

    # throughput block
    # rate 1/3 reaches column 67, so all 46 layers are active as in the throughput budget
    vs.channel_decode("throughput.vec", sized(J(tbs=8424, qm=2, report=1, early_term=0, max_iter=8), 1 / 3),
                      "awgn", 5.0, 4000, blk="throughput.blk")


harq_stored = jobmodel.harq_stored


def harq_decode(vs, vec, job, llr, store, image=False):
    job = copy.copy(job)
    job.op = 1
    job.tag = vs._tag(vec)
    result = jobmodel.decode_job(job, llr, b"", vs.regs, store)
    vs._lines(vec).extend(vecio.job_lines(job, llr, b"", result.payload, result.reports,
                                          vecio.decode_cpl(result), harq=harq_stored(store, job, result.seg),
                                          harq_image=store.image(job.harq_pid) if image else None))
    return result


def harq_ncb_chain(vs, vec, base, steps, snr, salt, store):
    """Transmissions of one payload on one process, each step (first, rv, qm, g, tbs_lbrm or 0)."""
    payload = vs.payload(base, vs.rng(salt))
    sizes = []
    for number, (first, rv, qm, g, tbs_lbrm) in enumerate(steps):
        job = dataclasses.replace(base, harq_first=first, rv=rv, qm=qm, g=g, lbrm=int(tbs_lbrm != 0),
                                  tbs_lbrm=tbs_lbrm)
        seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
        if params.descriptor_error(seg, job.g, job.qm, job.layers, True, HARQ_STRIDE) is not None:
            raise AssertionError(f"{job} is refused by descriptor validation")
        llr, _ = channel_llrs(vs, job, snr, salt + 1 + number, payload)
        harq_decode(vs, vec, job, llr, store, image=True)
        sizes.append((seg.ncb, compand.soft_stride(job.harq_format, seg.ncb, seg.zc), seg.c))
    stride_pairs = [(a[1], b[1]) for a, b in zip(sizes, sizes[1:])]
    if len({ncb for ncb, _, _ in sizes}) < 3 or not any(b < a for a, b in stride_pairs) \
            or not any(b > a for a, b in stride_pairs):
        raise AssertionError(f"process {base.harq_pid} needs three Ncb and S both falling and rising: {sizes}")


def channel_llrs(vs, job, snr, salt, payload=None):
    rng = vs.rng(salt)
    payload = payload if payload is not None else vs.payload(job, rng)
    llr, _ = vs.llrs(job, payload, "awgn", snr, rng)
    return llr, payload


def find_combine_rescue(vs, first, second, snrs, salt0, tries=400):
    """Two transmissions of one payload where the first fails and the combination passes."""
    for attempt in range(tries):
        rng = vs.rng(salt0 + attempt)
        payload = vs.payload(first, rng)
        snr = snrs[attempt % len(snrs)]
        llr1, _ = vs.llrs(first, payload, "awgn", snr, rng)
        llr2, _ = vs.llrs(second, payload, "awgn", snr, rng)
        store = jobmodel.HarqStore()
        one = jobmodel.decode_job(first, llr1, b"", vs.regs, store)
        two = jobmodel.decode_job(second, llr2, b"", vs.regs, store)
        if not one.tb_crc_ok and two.tb_crc_ok:
            return llr1, llr2
    raise RuntimeError(f"no pair rescued by combining found for {first}")


def build_harq(vs):
    # the testbench finds each case by its process number
    J = jobmodel.Job
    small, large = "harq.vec", "harq_large.vec"
    store = jobmodel.HarqStore()

    # pid 1 repeats rv 0, pid 2 sends rv 0 then rv 2
    for pid, rv, salt in ((1, 0, 100), (2, 2, 600)):
        first = sized(J(tbs=320, qm=2, harq=1, harq_first=1, harq_pid=pid, report=1, queue=pid), 0.75)
        second = dataclasses.replace(first, harq_first=0, rv=rv)
        llr1, llr2 = find_combine_rescue(vs, first, second, [-1.5, -1.0, -0.5, 0.0, 0.5], salt)
        harq_decode(vs, small, first, llr1, store)
        harq_decode(vs, small, second, llr2, store)

    # pid 3 and 4 start mid-buffer on an empty soft buffer
    for pid, rv in ((3, 2), (4, 3)):
        job = sized(J(tbs=200, bg2=1, qm=2, harq=1, harq_first=1, harq_pid=pid, rv=rv, report=1,
                      queue=pid), 0.5)
        harq_decode(vs, small, job, channel_llrs(vs, job, 2.0, 700 + pid)[0], store)

    # pid 5, saturated input repeated about six times, then combined again
    sat = J(tbs=200, qm=2, g=4000, harq=1, harq_first=1, harq_pid=5, report=1, queue=5)
    payload = vs.payload(sat, vs.rng(800))
    for salt, job in enumerate((sat, dataclasses.replace(sat, harq_first=0, rv=1))):
        rng = vs.rng(801 + salt)
        result = harq_decode(vs, small, job, saturated_llrs(job, payload, vs, rng, 0.0), store)
        stored = store.read(5, 0, result.seg.ncb)
        if not (np.abs(stored) == 127).all():
            raise AssertionError("saturated soft buffer has values below 127")

    # pid 6 limited buffer, pid 7 maximum filler, pid 8 lifting size 2
    for pid, base, rv, snr in (
            (6, J(tbs=600, qm=2, lbrm=1, tbs_lbrm=1200), 3, 1.0),
            (7, J(tbs=104, bg2=1, qm=2), 2, 0.0),
            (8, J(tbs=24, qm=2), 1, 0.0)):
        first = sized(dataclasses.replace(base, harq=1, harq_first=1, harq_pid=pid, report=1, queue=pid),
                      0.6)
        llr, payload = channel_llrs(vs, first, snr, 900 + pid)
        harq_decode(vs, small, first, llr, store)
        second = dataclasses.replace(first, harq_first=0, rv=rv)
        harq_decode(vs, small, second, channel_llrs(vs, second, snr, 950 + pid, payload)[0], store)

    # pid 10 and 11, a pair on one process and a first transmission on another, Zc 32
    first = sized(J(tbs=640, qm=2, harq=1, harq_first=1, harq_pid=10, report=1), 0.5)
    llr, payload = channel_llrs(vs, first, 1.0, 1010)
    harq_decode(vs, small, first, llr, store)
    second = dataclasses.replace(first, harq_first=0, rv=2)
    harq_decode(vs, small, second, channel_llrs(vs, second, 1.0, 1011, payload)[0], store)
    other = sized(J(tbs=600, qm=4, harq=1, harq_first=1, harq_pid=11, report=1), 0.5)
    harq_decode(vs, small, other, channel_llrs(vs, other, 3.0, 1012)[0], store)

    # pid 40, three blocks on 384 lanes, rv 0 then rv 2
    multi = sized(J(tbs=9000, bg2=1, qm=4, harq=1, harq_first=1, harq_pid=40, report=1, queue=2), 0.8)
    llr, payload = channel_llrs(vs, multi, 2.0, 1040)
    harq_decode(vs, large, multi, llr, store)
    again = dataclasses.replace(multi, harq_first=0, rv=2)
    harq_decode(vs, large, again, channel_llrs(vs, again, 2.0, 1041, payload)[0], store)

    # combining jobs whose Ncb and S differ from those of the job before them on the process, the
    # whole soft buffer of the process expected after each job; pids 12 and 13 at Zc 28 (N 1,848),
    # pids 42 and 43 with two blocks at Zc 208 (N 10,400)
    ncb_small, ncb_large = "harq_ncb.vec", "harq_ncb_large.vec"
    base = J(tbs=600, harq=1, harq_pid=12, report=1, queue=1)
    harq_ncb_chain(vs, ncb_small, base, [(1, 0, 2, 2000, 0), (0, 2, 4, 800, 800), (0, 3, 2, 900, 0),
                                         (0, 1, 2, 700, 1000)], 0.0, 1100, store)
    base = J(tbs=600, harq=1, harq_pid=13, report=1, queue=2)
    harq_ncb_chain(vs, ncb_small, base, [(1, 0, 2, 700, 500), (0, 0, 4, 1200, 0), (0, 2, 2, 1000, 1200),
                                         (0, 3, 2, 600, 800)], 0.5, 1200, store)
    base = J(tbs=4000, bg2=1, harq=1, harq_pid=42, report=1, queue=3)
    harq_ncb_chain(vs, ncb_large, base, [(1, 0, 4, 12000, 0), (0, 2, 4, 8000, 8000), (0, 1, 2, 10000, 0),
                                         (0, 3, 4, 6000, 11000)], 0.0, 1300, store)
    base = J(tbs=4000, bg2=1, harq=1, harq_pid=43, report=1, queue=4)
    harq_ncb_chain(vs, ncb_large, base, [(1, 0, 4, 8000, 8000), (0, 1, 4, 12000, 0), (0, 2, 2, 6000, 11000)],
                   0.5, 1400, store)


def build_encode(vs):
    J = jobmodel.Job
    small, large, loop = "encode_cases.vec", "encode_large.vec", "encode_loop.vec"

    # every rv with maximum filler, every qm with G not a multiple of 8, layers, limited buffer
    jobs = []
    for rv in range(4):
        jobs.append(sized(J(tbs=104, bg2=1, qm=2, rv=rv), 0.4))
        jobs.append(sized(J(tbs=640, qm=4, rv=rv), 0.6))
        jobs.append(sized(J(tbs=600, qm=2, lbrm=1, tbs_lbrm=1200, rv=rv), 0.45))
    for qm, g in ((1, 1001), (2, 1234), (4, 1500), (6, 1002), (8, 1992)):
        jobs.append(J(tbs=200, bg2=1, qm=qm, rv=qm % 4, g=g))
    jobs.append(sized(J(tbs=480, qm=2, layers=3, rv=1), 0.5))
    jobs.append(J(tbs=200, bg2=1, qm=2, lbrm=1, tbs_lbrm=420, rv=3, g=722))
    jobs.append(J(tbs=24, qm=2, g=134))
    jobs.append(J(tbs=24, qm=1, g=1001, rv=2))
    for salt, job in enumerate(jobs):
        vs.encode(small, job, 300 + salt)

    # 384 lanes: the largest CRC16 and smallest CRC24A sizes, the throughput block, several blocks
    for salt, job in enumerate([
            sized(J(tbs=3824, qm=2), 0.5),
            sized(J(tbs=3840, qm=4, rv=1), 0.6),
            sized(J(tbs=8424, qm=2), 1 / 3),
            sized(J(tbs=15976, qm=6, rv=2), 0.85),
            sized(J(tbs=6000, bg2=1, qm=4, rv=3), 0.6),
            sized(J(tbs=24000, qm=8, layers=2, rv=1), 0.9)]):
        vs.encode(large, job, 400 + salt)

    # each encode job followed by the decode of its coded bits as saturated llrs
    for salt, job in enumerate([sized(J(tbs=200, bg2=1, qm=2), 0.5), sized(J(tbs=640, qm=4, rv=2), 0.3),
                                sized(J(tbs=104, bg2=1, qm=6, rv=3), 0.4), J(tbs=24, qm=1, g=301, rv=1)]):
        payload = vs.payload(job, vs.rng(500 + salt))
        vs.encode(loop, job, 0, payload=payload)
        bits = jobmodel.encode_job(job, payload)[2]
        decode = dataclasses.replace(job, scale=0x800, report=1)
        result = vs.decode(loop, decode, np.where(bits == 0, 127, -127).astype(np.int8).tobytes())
        if result.payload != payload or not result.tb_crc_ok or not all(b.crc_ok for b in result.blocks):
            raise AssertionError(f"saturated decode of {job} does not return the payload")


def build_tput(vs):
    J = jobmodel.Job
    store = jobmodel.HarqStore()

    # the throughput block as a first transmission, its soft buffer expected after the job
    block = sized(J(tbs=8424, qm=2, report=1, early_term=0, max_iter=8, harq=1, harq_first=1), 1 / 3)
    harq_decode(vs, "throughput_harq.vec", block, channel_llrs(vs, block, 5.0, 4000)[0], store)

    # one BG1 Zc 384 block at E 64,000 and at 25,344, with and without HARQ; a high SNR stops
    # the decode early, so the cores take blocks faster than the input path loads them
    for salt, (qm, g) in enumerate(((2, 64000), (1, 25344))):
        plain = J(tbs=8424, qm=qm, g=g, report=1)
        llr, _ = channel_llrs(vs, plain, 8.0, 4100 + salt)
        vs.decode("fill.vec", plain, llr)
        harq_decode(vs, "fill.vec", dataclasses.replace(plain, harq=1, harq_first=1), llr, store)


def stops_before_shorter(job, regs, block, g, retry):
    stop = _stop_layer(job, regs, block, g, block.layers, retry)
    if stop is None or stop == block.layers[-1]:
        return False
    following = block.layers[block.layers.index(stop) + 1]
    return g.degree[following] < g.degree[stop]


def wrong_crc_llrs(vs, job, snr, rng):
    """Noisy LLRs of a valid codeword whose information bits fail the TB CRC (one block)."""
    seg = params.segment(job.tbs, job.bg)
    bits = jobmodel.unpack_bits(vs.payload(job, rng), job.tbs)
    info = jobmodel.segment_payload(bits, seg)[0]
    info[seg.kprime - 1 - int(rng.integers(0, seg.l_tb))] ^= 1
    word = encoder.encode_block(info, job.bg, seg.zc)
    coded = ratematch.select(word, seg, params.start_position(seg, job.rv), job.g, job.qm)

    # the same bits through py3gpp's encoder and rate matcher
    blocks = np.where(np.arange(seg.k) < seg.kprime, info.astype(np.int64), -1)[:, None]
    ref = reference.nrRateMatchLDPC(reference.ldpc_encode(blocks, job.bg, seg.zc), job.g, job.rv,
                                    reference.MODULATION[job.qm], 1).astype(np.uint8)
    if not np.array_equal(ref, coded):
        raise AssertionError(f"py3gpp and model coded bits differ for {job}")
    y, _ = channel.transmit(coded, "awgn", snr, job.qm, rng)
    demapper = channel.Demapper()
    job.scale = demapper.scale("awgn")
    return demapper.soft_bytes(y, "awgn")


def find_stop_retry(vs, base, snrs, salt0, tries=400):
    """A block that stops before a shorter layer with its CRC failing, and whose retry does too."""
    for attempt in range(tries):
        rng = vs.rng(salt0 + attempt)
        job = copy.copy(base)
        llr = wrong_crc_llrs(vs, job, snrs[attempt % len(snrs)], rng)
        result = jobmodel.decode_job(job, llr, b"", vs.regs, jobmodel.HarqStore())
        block = result.blocks[0]
        if not block.retried or block.first_attempt[1] < 2 or not block.first_attempt[2]:
            continue
        g = code.graph(job.bg, result.seg.zc)
        if stops_before_shorter(job, vs.regs, block, g, False) and \
                stops_before_shorter(job, vs.regs, block, g, True):
            return job, llr
    raise RuntimeError(f"no block stopping before a shorter layer with a failing CRC found for {base}")


def build_findings(vs):
    J = jobmodel.Job
    vec = "findings.vec"

    # early termination before a shorter layer, CRC failing on the codeword reached, then the retry
    # of the same block
    for salt, (base, snrs) in enumerate([
            (sized(J(tbs=560, qm=2, report=1, max_iter=20, retry=1, queue=1), 0.6), [1.6, 1.9, 2.2]),
            (sized(J(tbs=200, bg2=1, qm=2, report=1, max_iter=20, retry=1, queue=2), 0.4),
             [0.0, 0.5, 1.0])]):
        job, llr = find_stop_retry(vs, base, snrs, 100 + 1000 * salt)
        vs.decode(vec, job, llr)

    # full buffer, BG1 RV 1: k0 = 17 Zc falls inside the filler range, so entry 0 is the first
    # position after the filler (A = 32: k0 51, filler 42 to 59; A = 96: k0 102, filler 100 to 119)
    for salt, (tbs, qm, g) in enumerate([(32, 2, 160), (32, 1, 400), (96, 2, 300), (96, 4, 520)]):
        job = J(tbs=tbs, qm=qm, g=g, rv=1, report=1, queue=3)
        vs.channel_decode(vec, job, "awgn", 1.0, 200 + salt)
    store = jobmodel.HarqStore()
    for salt, (tbs, qm, g, pid) in enumerate([(32, 2, 150, 60), (96, 2, 500, 61)]):
        job = J(tbs=tbs, qm=qm, g=g, rv=1, report=1, harq=1, harq_first=1, harq_pid=pid, queue=4)
        harq_decode(vs, vec, job, channel_llrs(vs, job, 1.0, 300 + salt)[0], store)
    for salt, (tbs, qm, g) in enumerate([(32, 2, 130), (96, 1, 450)]):
        vs.encode(vec, J(tbs=tbs, qm=qm, g=g, rv=1, queue=5), 400 + salt)


# the command line goes into the first line of every file written
def write_sets(module, argv, out, seed, builders):
    command = f"python3 -m {module} " + " ".join(argv if argv is not None else sys.argv[1:])
    vs = VectorSet(out, command, seed, jobmodel.Registers())
    code.layer_order(1)
    code.layer_order(2)
    for build in builders:
        build(vs)
    vs.write()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.gen")
    parser.add_argument("--set", choices=sorted(BASE_SEED), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int)
    args = parser.parse_args(argv)
    seed = args.seed if args.seed is not None else BASE_SEED[args.set]
    builders = {"cases": build_cases, "bulk": build_bulk, "harq": build_harq, "encode": build_encode,
                "tput": build_tput, "findings": build_findings}
    write_sets("dv.model.gen", argv, args.out, seed, [builders[args.set]])


if __name__ == "__main__":
    main()
