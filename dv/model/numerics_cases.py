import argparse
import contextlib
import copy
import dataclasses
from unittest import mock

import numpy as np

from . import code, decoder, gen, job as jobmodel, params, ratematch, vecio

SEED = 6000
SCALE_ONE = 256
FRONT_END_SCALES = (1, 3, 64, 128, 160, 256, 384, 2047, 2048, 4095, 0)
# 15 values, so that with every input byte in turn each pair of byte and csi value comes up
CSI_VALUES = (0, 1, 2, 32, 63, 64, 65, 66, 96, 127, 128, 129, 192, 254, 255)
EXTREME_REGS = jobmodel.Registers(offset_bg1=31, retry_offset_bg1=0, offset_bg2=0, retry_offset_bg2=31)
J = jobmodel.Job
LOW_SNRS = (-2.0, -1.5, -1.0, -0.5, 0.0)


class CaseFile:
    """Jobs of one case file, kept so that the faults can be replayed on them."""

    def __init__(self, vs, name, regs=None):
        self.vs = vs
        self.name = name
        self.regs = regs or jobmodel.Registers()
        self.store = jobmodel.HarqStore()
        self.entries = []
        vs.files[name] = [vecio.header(vs.command, vs.seed), vecio.defaults_line(self.regs)]

    def decode(self, job, llr, csi=b""):
        job = copy.copy(job)
        job.op = 1
        job.report = 1
        job.tag = self.vs._tag(self.name)
        result = jobmodel.decode_job(job, llr, csi, self.regs, self.store)
        harq = gen.harq_stored(self.store, job, result.seg) if job.harq else None
        self.vs.files[self.name].extend(vecio.job_lines(job, llr, csi, result.payload, result.reports,
                                                        vecio.decode_cpl(result), harq=harq))
        self.entries.append((job, llr, csi, observed(result, harq)))
        return result


def observed(result, harq):
    return (result.payload, tuple(result.reports), tuple(sorted(vecio.decode_cpl(result).items())),
            harq or b"")


def outcome(job, llr, csi, regs, store):
    """What the ports show for a job, a descriptor error included."""
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    if params.descriptor_error(seg, job.g, job.qm, job.layers) is not None:
        return ("descriptor error",)
    result = jobmodel.decode_job(job, llr, csi, regs, store)
    harq = gen.harq_stored(store, job, result.seg) if job.harq else None
    return observed(result, harq)


def check_faults(title, cases, faults):
    """Every fault must change what the ports show for at least one job of the test."""
    print(f"{title}:")
    for name, patches in faults:
        differ = 0
        total = 0
        for case in cases:
            store = jobmodel.HarqStore()
            with contextlib.ExitStack() as stack:
                for target, attr, value in patches:
                    stack.enter_context(mock.patch.object(target, attr, value))
                for job, llr, csi, expected in case.entries:
                    total += 1
                    differ += outcome(job, llr, csi, case.regs, store) != expected
        print(f"  {name:48s} {differ:3d} of {total} jobs differ")
        if differ == 0:
            raise AssertionError(f"{title}: no job shows the fault '{name}'")


def signed(v, mag):
    return np.where(v < 0, -mag, mag).astype(np.int32)


def product(x, scale, gain):
    return np.asarray(x, dtype=np.int64) * int(scale) * np.asarray(gain, dtype=np.int64)


def channel_llrs(vs, job, snr, salt, kind="awgn", payload=None):
    rng = vs.rng(salt)
    payload = payload if payload is not None else vs.payload(job, rng)
    llr, csi = vs.llrs(job, payload, kind, snr, rng)
    return llr, csi


# front end

def front_end_faults():
    def toward_zero(x, scale, gain):
        v = product(x, scale, gain)
        return signed(v, np.minimum(np.abs(v) >> 14, 31))

    def half_up(x, scale, gain):
        return np.clip((product(x, scale, gain) + (1 << 13)) >> 14, -31, 31).astype(np.int32)

    def half_even(x, scale, gain):
        return np.clip(np.round(product(x, scale, gain) / (1 << 14)), -31, 31).astype(np.int32)

    def wraps(x, scale, gain):
        v = product(x, scale, gain)
        return signed(v, ((np.abs(v) + (1 << 13)) >> 14) & 31)

    def scale_11_bits(x, scale, gain):
        return original(x, int(scale) & 0x7FF, gain)

    def clip_minus_32(x, scale, gain):
        v = product(x, scale, gain)
        mag = (np.abs(v) + (1 << 13)) >> 14
        return np.where(v < 0, -np.minimum(mag, 32), np.minimum(mag, 31)).astype(np.int32)

    def keeps_minus_128(data):
        return np.frombuffer(bytes(data), dtype=np.int8).astype(np.int64)

    original = jobmodel.front_end
    return [(name, [(jobmodel, "front_end", fn)]) for name, fn in (
        ("rounding toward zero", toward_zero),
        ("rounding half up (add, then arithmetic shift)", half_up),
        ("rounding half to even", half_even),
        ("magnitude wraps in 5 bits instead of clipping", wraps),
        ("scale field taken as 11 bits", scale_11_bits),
        ("negative values clipped at -32", clip_minus_32))] + [
        ("-128 not read as -127", [(jobmodel, "to_signed", keeps_minus_128)])]


def build_front_end(vs):
    case = CaseFile(vs, "numerics_front_end.vec")
    base = J(tbs=640, g=1536, harq=1, harq_first=1, max_iter=2)
    every_byte = (np.arange(base.g) % 256).astype(np.uint8).tobytes()
    qms = (1, 2, 4, 6, 8)
    for number, scale in enumerate(FRONT_END_SCALES):
        job = dataclasses.replace(base, scale=scale, qm=qms[number % len(qms)], harq_pid=100 + number,
                                  queue=number % 8)
        seg = params.segment(job.tbs, job.bg)
        if job.g > seg.ncb - seg.f:
            raise AssertionError("front-end block repeats positions")
        case.decode(job, every_byte)
    check_faults("numerics_front_end.vec", [case], front_end_faults())


# csi

def csi_faults():
    def symbols(job, csi_bytes, index, fn):
        csi = np.frombuffer(bytes(csi_bytes), dtype=np.uint8).astype(np.int64)
        return fn(csi[index(job, len(csi))])

    def fault(index, fn):
        def gains(job, csi_bytes):
            if not job.csi:
                return np.full(job.g, 64, dtype=np.int64)
            return symbols(job, csi_bytes, index, fn)
        return gains

    per_symbol = lambda job, count: np.arange(job.g) // job.qm
    return [(name, [(jobmodel, "csi_gains", fault(index, fn))]) for name, index, fn in (
        ("gain without the threshold of 1", per_symbol, lambda c: c),
        ("threshold one step high (csi of 65 ignored)", per_symbol, lambda c: np.where(c > 65, c, 64)),
        ("threshold one step low (csi of 63 applied)", per_symbol, lambda c: np.where(c >= 63, c, 64)),
        ("threshold on the integer bits (2.0 and above)", per_symbol, lambda c: np.where(c >= 128, c, 64)),
        ("csi byte read as signed", per_symbol, lambda c: np.maximum(c.astype(np.int8).astype(np.int64), 64)),
        ("csi byte taken as 7 bits", per_symbol, lambda c: np.maximum(c & 0x7F, 64)),
        ("one csi byte per llr", lambda job, count: np.arange(job.g) % count, lambda c: np.maximum(c, 64)),
        ("one csi byte per qm times layers llrs",
         lambda job, count: np.arange(job.g) // (job.qm * job.layers), lambda c: np.maximum(c, 64)))]


def build_csi(vs):
    case = CaseFile(vs, "numerics_csi.vec")
    base = J(tbs=640, g=1536, csi=1, harq=1, harq_first=1, max_iter=2)
    llr = (np.arange(base.g) % 256).astype(np.uint8).tobytes()
    jobs = [dict(qm=qm, scale=64) for qm in (1, 2, 4, 6, 8)]
    jobs += [dict(qm=4, layers=2, scale=64), dict(qm=2, scale=4095), dict(qm=6, scale=8),
             dict(qm=8, scale=2048)]
    for number, fields in enumerate(jobs):
        job = dataclasses.replace(base, harq_pid=200 + number, queue=number % 8, **fields)
        symbols = job.g // job.qm
        csi = np.asarray(CSI_VALUES)[np.arange(symbols) % len(CSI_VALUES)].astype(np.uint8).tobytes()
        case.decode(job, llr, csi)
    check_faults("numerics_csi.vec", [case], csi_faults())


# harq combining with repetition

def add_ranks(job):
    """Circular-buffer position of every llr, its place among the adds to that position, and the count."""
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    k0 = params.start_position(seg, job.rv)
    position = ratematch.entry_positions(seg, k0, job.g, job.qm) - 2 * seg.zc
    rank = np.zeros(job.g, dtype=np.int64)
    count = np.zeros(seg.ncb, dtype=np.int64)
    for t in ratematch.accumulation_order(job.g, job.qm):
        rank[t] = count[position[t]]
        count[position[t]] += 1
    return position, rank, count[position]


def patterned(job, pattern):
    position, rank, count = add_ranks(job)
    values = [pattern(p, r, n) for p, r, n in zip(position, rank, count)]
    return np.asarray(values, dtype=np.int64).astype(np.int8).tobytes()


def stored_pattern(p, r, n):
    group = p % 8
    half = r < n // 2
    return {
        0: 31, 1: -31,
        2: (31, 31, 31, 7)[r] if r < 4 else 0,
        3: (-31, -31, -31, -7)[r] if r < 4 else 0,
        4: 1 if r == 0 else 0, 5: -1 if r == 0 else 0,
        6: 31 if r % 2 == 0 else -31,
        7: 31 if half else -31}[group]


def combining_pattern(p, r, n):
    group = (p // 8) % 6
    half = r < n // 2
    return {
        0: 31, 1: -31,
        2: 31 if half else -31, 3: -31 if half else 31,
        4: 31 if r % 2 == 0 else -31, 5: -31 if r % 2 == 0 else 31}[group]


def harq_path(fold_from_stored=False, fold_saturates=True, combine="sat127", first_reads=False):
    """input_path with one combining rule changed, for the fault check."""
    original = jobmodel.input_path

    def input_path(job, seg, llrs, gains, r, e, k0, harq_store):
        if not job.harq:
            return original(job, seg, llrs, gains, r, e, k0, harq_store)
        zc, ncb = seg.zc, seg.ncb
        c = jobmodel.front_end(llrs, job.scale, gains)
        soft, received = ratematch.accumulate(c, seg, k0, job.qm)
        stored = np.zeros(ncb, dtype=np.int64)
        if not job.harq_first or first_reads:
            stored = harq_store.read(job.harq_pid, r, ncb).astype(np.int64)
        position = ratematch.entry_positions(seg, k0, e, job.qm) - 2 * zc
        acc = stored.copy() if fold_from_stored else np.zeros(ncb, dtype=np.int64)
        for t in ratematch.accumulation_order(e, job.qm):
            acc[position[t]] += c[t]
            if fold_saturates:
                acc[position[t]] = min(max(acc[position[t]], -127), 127)
        total = acc if fold_from_stored else stored + np.clip(acc, -127, 127)
        if combine == "wrap":
            combined = total.astype(np.int8).astype(np.int64)
        elif combine == "sat128":
            combined = np.clip(total, -128, 127)
        else:
            combined = np.clip(total, -127, 127)
        fill_start, fill_stop = seg.cb_filler
        combined[fill_start:min(fill_stop, ncb)] = 127
        harq_store.write(job.harq_pid, r, combined)

        written = np.zeros(code.COLS[job.bg], dtype=bool)
        written[np.nonzero(received)[0] // zc] = True
        top = int(np.nonzero(written)[0].max()) if written.any() else 0
        history = np.nonzero(stored != 0)[0]
        if len(history):
            top = max(top, int((history.max() + 2 * zc) // zc))
        bank = np.zeros_like(soft)
        bank[2 * zc:2 * zc + ncb] = combined
        bank[seg.kprime:seg.k] = 0
        columns = np.zeros_like(written)
        columns[2:(2 * zc + ncb - 1) // zc + 1] = True
        return c, soft, received, bank, columns, top
    return input_path


def harq_faults():
    return [(name, [(jobmodel, "input_path", harq_path(**rule))]) for name, rule in (
        ("fold starts at the stored value", dict(fold_from_stored=True)),
        ("repeated llrs summed, saturated once", dict(fold_saturates=False)),
        ("combination wraps in 8 bits", dict(combine="wrap")),
        ("combination saturates at -128", dict(combine="sat128")),
        ("first transmission reads the soft buffer", dict(first_reads=True)))]


def build_harq(vs):
    case = CaseFile(vs, "numerics_harq.vec")
    rng = vs.rng(300)
    first = J(tbs=24, bg2=1, qm=2, g=3200, scale=SCALE_ONE, harq=1, harq_first=1, harq_pid=60, queue=4,
              max_iter=2)
    position, rank, count = add_ranks(first)
    if not (count == 10).all():
        raise AssertionError("every position must receive 10 llrs")
    case.decode(first, patterned(first, stored_pattern))
    again = dataclasses.replace(first, harq_first=0)
    case.decode(again, patterned(again, combining_pattern))
    stored = case.store.read(60, 0, params.segment(24, 2).ncb)
    for value in (127, -127, 0):
        if not (stored == value).any():
            raise AssertionError(f"combined soft buffer never holds {value}")
    third = dataclasses.replace(first, harq_first=0, rv=2, qm=4, g=640)
    case.decode(third, rng.choice([-31, -20, 20, 31], third.g).astype(np.int8).tobytes())
    fresh = dataclasses.replace(first, rv=3, g=320)
    case.decode(fresh, rng.integers(-20, 21, fresh.g).astype(np.int8).tobytes())
    check_faults("numerics_harq.vec", [case], harq_faults())


# offsets and retry

def offset_faults():
    original = jobmodel.Registers.offsets

    def narrow(regs, job):
        offset, retry = original(regs, job)
        return offset & 15, retry & 15

    def retry_same(regs, job):
        offset, _ = original(regs, job)
        return offset, offset

    def retry_override_ignored(regs, job):
        offset, _ = original(regs, job)
        return offset, original(regs, dataclasses.replace(job, retry_offset_override=0))[1]

    def overrides_swapped(regs, job):
        swapped = dataclasses.replace(job, offset_override=job.retry_offset_override,
                                      retry_offset_override=job.offset_override)
        return original(regs, swapped)

    def graphs_swapped(regs, job):
        return original(regs, dataclasses.replace(job, bg2=1 - job.bg2))

    def zero_is_default(regs, job):
        plain = dataclasses.replace(job, offset_override=job.offset_override and job.offset != 0,
                                    retry_offset_override=job.retry_offset_override and job.retry_offset != 0)
        return original(regs, plain)

    def wrapping(read, old, offset):
        # the subtraction is taken modulo 32 instead of stopping at zero
        q = np.clip(read - old, -decoder.APP_MAX, decoder.APP_MAX)
        mag = np.minimum(np.abs(q), decoder.MAG_MAX)
        first = np.argmin(mag, axis=1)[:, None, :]
        min1 = np.take_along_axis(mag, first, axis=1)
        rest = mag.copy()
        np.put_along_axis(rest, first, decoder.MAG_MAX + 1, axis=1)
        min2 = rest.min(axis=1, keepdims=True)
        min1 = (min1 - offset) & 31
        min2 = (min2 - offset) & 31
        sign = q < 0
        parity = np.bitwise_xor.reduce(sign, axis=1, keepdims=True)
        edge = np.arange(q.shape[1])[None, :, None]
        new_mag = np.where(edge == first, min2, min1)
        new_msg = np.where(sign ^ parity, -new_mag, new_mag).astype(np.int16)
        return q, new_msg, np.clip(q + new_msg, -decoder.APP_MAX, decoder.APP_MAX).astype(np.int16)

    faults = [(name, [(jobmodel.Registers, "offsets", fn)]) for name, fn in (
        ("offset fields taken as 4 bits", narrow),
        ("retry with the first offset", retry_same),
        ("RETRY_OFFSET_OVERRIDE ignored", retry_override_ignored),
        ("override bits swapped", overrides_swapped),
        ("base-graph registers swapped", graphs_swapped),
        ("offset 0 in the descriptor taken as no override", zero_is_default))]
    return faults + [("offset subtraction wraps below zero", [(decoder, "check_node", wrapping)])]


@dataclasses.dataclass
class Wanted:
    regs: jobmodel.Registers
    test: object


def marginal(vs, job, snrs, salt0, wanted, tries=200):
    """Channel llrs of a job whose model result meets a condition."""
    for attempt in range(tries):
        llr, _ = channel_llrs(vs, job, snrs[attempt % len(snrs)], salt0 + attempt)
        probe = copy.copy(job)
        result = jobmodel.decode_job(probe, llr, b"", wanted.regs, jobmodel.HarqStore())
        if wanted.test(result):
            return llr
    raise RuntimeError(f"no channel found for {job}")


def build_offsets(vs):
    plain = CaseFile(vs, "numerics_offsets.vec")
    extreme = CaseFile(vs, "numerics_offsets_regs.vec", EXTREME_REGS)
    fails_first = lambda result: result.blocks[0].retried
    passes = lambda result: result.tb_crc_ok
    fails = lambda result: not result.tb_crc_ok

    bg1 = gen.sized(J(tbs=480, qm=2, max_iter=8, scale=96), 0.6)
    bg2 = gen.sized(J(tbs=200, bg2=1, qm=2, max_iter=8, scale=96), 0.5)

    # one channel for every offset, decodable with a small offset
    for number, (base, salt) in enumerate(((bg1, 400), (bg2, 450))):
        llr = marginal(vs, base, [1.0, 1.5, 2.0], salt, Wanted(plain.regs, passes))
        for offset in (0, 1, 15, 16, 30, 31):
            plain.decode(dataclasses.replace(base, offset_override=1, offset=offset, queue=number), llr)

    # retry from offset 31 to 0 and back, with either override alone
    for number, base in enumerate((bg1, bg2)):
        tried = dataclasses.replace(base, retry=1, queue=2 + number)
        for salt, fields in enumerate((
                dict(offset_override=1, offset=31, retry_offset_override=1, retry_offset=0),
                dict(offset_override=1, offset=31),
                dict(retry_offset_override=1, retry_offset=31),
                dict(offset_override=1, offset=0, retry_offset_override=1, retry_offset=31))):
            job = dataclasses.replace(tried, **fields)
            plain.decode(job, marginal(vs, job, LOW_SNRS, 500 + 50 * salt + 25 * number,
                                       Wanted(plain.regs, fails_first)))

    # register defaults at 31 and 0, swapped between the base graphs
    for number, base in enumerate((bg1, bg2)):
        for salt, fields in enumerate((dict(retry=1), dict(), dict(retry=1, offset_override=1, offset=1))):
            job = dataclasses.replace(base, queue=4 + number, **fields)
            test = fails_first if job.retry else fails
            extreme.decode(job, marginal(vs, job, LOW_SNRS, 700 + 50 * salt + 25 * number,
                                         Wanted(extreme.regs, test)))
    check_faults("numerics_offsets.vec and numerics_offsets_regs.vec", [plain, extreme], offset_faults())


# rate recovery at the maximum filler

def rate_faults():
    segment = params.segment
    start_position = params.start_position

    def limited(fn):
        def patched(a, bg, lbrm=False, tbs_lbrm=0):
            seg = segment(a, bg, lbrm, tbs_lbrm)
            if lbrm:
                seg = dataclasses.replace(seg, ncb=min(seg.n, fn(tbs_lbrm, seg.c)))
            return seg
        return patched

    def k0_from_n(seg, rv):
        return start_position(dataclasses.replace(seg, ncb=seg.n), rv)

    def no_skip(seg, k0):
        return (k0 + np.arange(seg.ncb)) % seg.ncb

    def wrap_at_n(seg, k0):
        start, stop = seg.cb_filler
        positions = (k0 + np.arange(seg.n)) % seg.n
        return positions[(positions < start) | (positions >= stop)]

    return [
        ("limited buffer ignored", [(params, "segment", limited(lambda t, c: 1 << 40))]),
        ("3 TBS_LBRM taken in 32 bits",
         [(params, "segment", limited(lambda t, c: ((3 * t) & 0xFFFFFFFF) // (2 * c)))]),
        ("Ncb rounded up", [(params, "segment", limited(lambda t, c: -(-3 * t // (2 * c))))]),
        ("k0 from N instead of Ncb", [(params, "start_position", k0_from_n)]),
        ("filler positions take llrs that are then dropped", [(ratematch, "ring", no_skip)]),
        ("circular buffer wraps at N", [(ratematch, "ring", wrap_at_n)])]


def build_rate(vs):
    case = CaseFile(vs, "numerics_rate.vec")
    base = J(tbs=168, bg2=1, qm=2, max_iter=8)
    seg = params.segment(base.tbs, base.bg)
    if seg.zc != 32 or seg.f != 136:
        raise AssertionError("A = 168 is not the largest filler at 32 lanes")
    jobs = []
    for rv in range(4):
        jobs.append((dict(rv=rv, g=640), True))
        jobs.append((dict(rv=rv, g=1700, qm=4), True))

    # Ncb 258 and 259 sit just past the filler end, and 600 and 601 put k0 of RV 1 inside it
    for rv in range(4):
        jobs.append((dict(rv=rv, g=600, lbrm=1, tbs_lbrm=172), True))
    jobs.append((dict(rv=3, g=600, lbrm=1, tbs_lbrm=173), True))
    for tbs_lbrm in (400, 401):
        jobs.append((dict(rv=1, g=800, lbrm=1, tbs_lbrm=tbs_lbrm), True))
        jobs.append((dict(rv=1, g=800, lbrm=1, tbs_lbrm=tbs_lbrm), False))

    # Ncb of N - 1 and N, and reference sizes whose triple does not fit 32 bits
    for rv in range(4):
        jobs.append((dict(rv=rv, g=1200, lbrm=1, tbs_lbrm=1066), True))
    jobs.append((dict(rv=3, g=1200, lbrm=1, tbs_lbrm=1066), False))
    jobs.append((dict(rv=3, g=1200, lbrm=1, tbs_lbrm=1067), True))
    for rv, tbs_lbrm in ((2, 0xFFFFFFFF), (3, 1431656099), (1, 0xAAAAAAAB)):
        jobs.append((dict(rv=rv, g=1200, lbrm=1, tbs_lbrm=tbs_lbrm), True))
        jobs.append((dict(rv=rv, g=1200, lbrm=1, tbs_lbrm=tbs_lbrm), False))

    for number, (fields, harq) in enumerate(jobs):
        job = dataclasses.replace(base, **fields)
        if harq:
            job = dataclasses.replace(job, harq=1, harq_first=1, harq_pid=300 + number)
        job.queue = number % 8
        limited = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
        if params.descriptor_error(limited, job.g, job.qm, job.layers) is not None:
            raise AssertionError(f"rate-recovery job {fields} is refused")
        llr, _ = channel_llrs(vs, job, 0.0, 800 + number)
        case.decode(job, llr)

    k0 = {(t, rv): params.start_position(params.segment(168, 2, 1, t), rv)
          for t in (172, 400) for rv in (1, 2, 3)}
    filler_start, filler_stop = seg.cb_filler
    inside = [key for key, value in k0.items() if filler_start <= value < filler_stop]
    if sorted(inside) != [(172, 2), (172, 3), (400, 1)]:
        raise AssertionError(f"k0 inside the filler for {inside}")
    check_faults("numerics_rate.vec", [case], rate_faults())


# erased channel values

def erased_faults():
    original = jobmodel.input_path

    def every_stored_column(job, seg, llrs, gains, r, e, k0, harq_store):
        out = list(original(job, seg, llrs, gains, r, e, k0, harq_store))
        if job.harq and not job.harq_first:
            out[5] = max(out[5], (2 * seg.zc + seg.ncb - 1) // seg.zc)
        return tuple(out)

    def nonzero_only(job, seg, llrs, gains, r, e, k0, harq_store):
        out = list(original(job, seg, llrs, gains, r, e, k0, harq_store))
        values = np.nonzero(out[3])[0]
        values = values[(values < seg.kprime) | (values >= seg.k)]
        out[5] = int(values.max() // seg.zc) if len(values) else 0
        return tuple(out)

    def no_threshold(job, csi_bytes):
        if not job.csi:
            return np.full(job.g, 64, dtype=np.int64)
        csi = np.frombuffer(bytes(csi_bytes), dtype=np.uint8).astype(np.int64)
        return csi[np.arange(job.g) // job.qm]

    return [
        ("T counts every column of the stored buffer", [(jobmodel, "input_path", every_stored_column)]),
        ("T counts only columns with a nonzero value", [(jobmodel, "input_path", nonzero_only)]),
        ("csi below 1 applied as a gain", [(jobmodel, "csi_gains", no_threshold)])]


def build_erased(vs):
    case = CaseFile(vs, "numerics_erased.vec")
    bg1 = J(tbs=640, qm=2, g=1536, max_iter=8)
    zero = bytes(bg1.g)
    case.decode(bg1, zero)
    case.decode(dataclasses.replace(bg1, early_term=0, max_iter=3, queue=1), zero)
    filler = J(tbs=168, bg2=1, qm=2, g=1000, rv=2, queue=2)
    case.decode(filler, bytes(filler.g))

    # erased by the scale, and csi of 0 and 1 that must leave the llrs as they are
    llr, _ = channel_llrs(vs, bg1, 2.0, 900)
    case.decode(dataclasses.replace(bg1, scale=0, queue=3), llr)
    for value in (0, 1, 64):
        job = dataclasses.replace(bg1, csi=1, scale=96, queue=4)
        case.decode(job, llr, bytes([value]) * (job.g // job.qm))
    for entry in case.entries[:4]:
        payload, _, cpl, _ = entry[3]
        if any(payload) or dict(cpl)["status"] != jobmodel.STATUS_OK:
            raise AssertionError("an erased block must decode to zeros with the CRC passing")

    # an erased first transmission reaching the last columns, then a short combination, and the
    # other way round; the noiseless blocks carry zero punctured bits, so they stop after the first
    # sweep unless a layer beyond the rule of the highest column is taken in
    high = J(tbs=640, qm=2, g=900, rv=2, harq=1, harq_first=1, harq_pid=80, queue=5, max_iter=8)
    case.decode(high, bytes(high.g))
    low = dataclasses.replace(high, rv=0, harq_first=0)
    low.g = gen.whole_columns(low, 32)
    clean = gen.zero_punctured(vs, low, 950)
    case.decode(low, channel_llrs(vs, low, 0, 950, "noiseless", clean)[0])
    start = dataclasses.replace(low, harq_first=1, harq_pid=81, queue=6)
    case.decode(start, channel_llrs(vs, start, 0, 990, "noiseless", clean)[0])
    case.decode(dataclasses.replace(start, rv=2, harq_first=0), bytes(start.g))
    iterations = [dict(entry[3][2])["iter_max"] for entry in case.entries[-3:]]
    if iterations != [1, 1, 2]:
        raise AssertionError(f"noiseless HARQ blocks stop after sweeps {iterations}, not 1, 1 and 2")
    check_faults("numerics_erased.vec", [case], erased_faults())


SETS = {"front_end": build_front_end, "csi": build_csi, "harq": build_harq, "offsets": build_offsets,
        "rate": build_rate, "erased": build_erased}


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.numerics_cases")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    gen.write_sets("dv.model.numerics_cases", argv, args.out, SEED, SETS.values())


if __name__ == "__main__":
    main()
