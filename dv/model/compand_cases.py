import argparse
import contextlib
import copy
import dataclasses
from unittest import mock

import numpy as np

from . import compand, gen, job as jobmodel, params, vecio

SEED = 7000
J = jobmodel.Job
VEC = "compand.vec"


class CaseFile:
    """Jobs of compand.vec with one soft-buffer store shared by every process."""

    def __init__(self, vs):
        self.vs = vs
        self.store = jobmodel.HarqStore()
        self.entries = []
        vs.files[VEC] = [vecio.header(vs.command, vs.seed), vecio.defaults_line(vs.regs)]

    def decode(self, job, llr, preload=None, image=False):
        job = copy.copy(job)
        job.op = 1
        job.report = 1
        job.tag = self.vs._tag(VEC)
        seg = segment(job)
        stride = compand.soft_stride(job.harq_format, seg.ncb, seg.zc)
        if params.descriptor_error(seg, job.g, job.qm, job.layers) is not None or \
                seg.c * stride > gen.HARQ_STRIDE or job.zc_limit < seg.zc:
            raise AssertionError(f"{job} does not run on the 32-lane testbench")
        if preload is not None:
            self.store.memory[job.harq_pid] = bytearray(preload)
        result = jobmodel.decode_job(job, llr, b"", self.vs.regs, self.store)
        self.entries.append((job, llr, preload, observed(self.store, job, result)))
        lines = vecio.job_lines(job, llr, b"", result.payload, result.reports, vecio.decode_cpl(result),
                                harq=jobmodel.harq_stored(self.store, job, result.seg),
                                harq_image=self.store.image(job.harq_pid) if image else None)

        # bytes placed in the process before the job, right after the job line
        if preload is not None:
            lines[1:1] = vecio.hex_lines("harq_preload", preload)
        self.vs.files[VEC].extend(lines)
        return result

    def codes(self, job, r=0):
        """Stored codes of block r after the last job on the process, from the packed bytes."""
        seg = segment(job)
        raw = self.store.raw(job.harq_pid, r, seg.ncb, seg.zc, job.harq_format)
        return unpack_codes(job.harq_format, raw, seg.ncb, seg.zc)


def observed(store, job, result):
    return (result.payload, tuple(result.reports), tuple(sorted(vecio.decode_cpl(result).items())),
            jobmodel.harq_stored(store, job, result.seg))


@dataclasses.dataclass
class Case(J):
    zc_limit: int = 32


def segment(job):
    return params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)


def columns(seg):
    count = -(-seg.ncb // seg.zc)
    return count, seg.ncb - (count - 1) * seg.zc


# An independent packer of raw codes, so that a preload can hold patterns that compression never
# writes. pad sets the unused high bits of the last byte of every column.
def pack_codes(fmt, codes, ncb, zc, pad=False):
    w = compand.WIDTH[fmt]
    out = bytearray()
    for start in range(0, ncb, zc):
        lanes = min(zc, ncb - start)
        size = -(-w * lanes // 8)
        word = 0
        for k in range(lanes):
            word |= (int(codes[start + k]) & ((1 << w) - 1)) << (w * k)
        if pad:
            word |= ((1 << (8 * size)) - 1) & ~((1 << (w * lanes)) - 1)
        out += word.to_bytes(size, "little")
    return bytes(out)


def unpack_codes(fmt, data, ncb, zc):
    w = compand.WIDTH[fmt]
    codes = []
    offset = 0
    for start in range(0, ncb, zc):
        lanes = min(zc, ncb - start)
        size = -(-w * lanes // 8)
        word = int.from_bytes(data[offset:offset + size], "little")
        for k in range(lanes):
            code = (word >> (w * k)) & ((1 << w) - 1)
            codes.append(code - (1 << w) if code >> (w - 1) else code)
        offset += size
    return np.array(codes, dtype=np.int64)


def llrs(vs, job, snr, salt, payload=None):
    return gen.channel_llrs(vs, job, snr, salt, payload)


def find_rescue(vs, first, second, snrs, salt0, tries=400):
    """A payload whose first transmission fails and whose combination passes in the job's format."""
    for attempt in range(tries):
        llr1, payload = llrs(vs, first, snrs[attempt % len(snrs)], salt0 + attempt)
        llr2, _ = llrs(vs, second, snrs[attempt % len(snrs)], salt0 + 1000 + attempt, payload)
        store = jobmodel.HarqStore()
        one = jobmodel.decode_job(first, llr1, b"", vs.regs, store)
        two = jobmodel.decode_job(second, llr2, b"", vs.regs, store)
        if not one.tb_crc_ok and two.tb_crc_ok:
            return llr1, llr2
    raise RuntimeError(f"no pair rescued by combining found for {first}")


def check_odd_and_partial(case, jobs):
    seen = {(job.harq_format, segment(job).zc % 2 == 1, segment(job).ncb % segment(job).zc != 0)
            for job in jobs}
    for fmt in (1, 2):
        if not any(f == fmt and odd for f, odd, _ in seen):
            raise AssertionError(f"{case}: no odd Zc in format {fmt}")


# first and combining transmissions; pids 200 to 202 at Zc 30 with the same rv, rescued by
# combining, pids 203 to 205 at odd Zc, rv 0 then rv 2; format 0 is the control
def build_combine(case):
    vs = case.vs
    jobs = []
    for fmt in (0, 1, 2):
        first = gen.sized(Case(tbs=640, qm=2, harq=1, harq_first=1, harq_pid=200 + fmt, queue=fmt,
                               harq_format=fmt), 0.75)
        second = dataclasses.replace(first, harq_first=0)
        llr1, llr2 = find_rescue(vs, first, second, [-1.5, -1.0, -0.5, 0.0, 0.5], 100 + 500 * fmt)
        case.decode(first, llr1)
        case.decode(second, llr2)
    for fmt, tbs in ((0, 304), (1, 304), (2, 256)):
        first = gen.sized(Case(tbs=tbs, qm=2, harq=1, harq_first=1, harq_pid=203 + fmt, queue=3 + fmt,
                               harq_format=fmt), 0.6)
        llr, payload = llrs(vs, first, 1.0, 1600 + fmt)
        case.decode(first, llr)
        second = dataclasses.replace(first, harq_first=0, rv=2)
        case.decode(second, llrs(vs, second, 1.0, 1700 + fmt, payload)[0])
        jobs += [first, second]
    check_odd_and_partial("combine", jobs)


# Three transmissions, the third compressing the combined history once more; pids 210 and 211 with
# a last partial column (Zc 15, Ncb 612), pids 212 and 213 at Zc 7 over the full buffer. The rate
# leaves columns that a later transmission does not receive, and their codes must not change.
def build_third(case):
    vs = case.vs
    for fmt in (1, 2):
        for pid, base in ((210 + fmt - 1, Case(tbs=304, lbrm=1, tbs_lbrm=408)),
                          (212 + fmt - 1, Case(tbs=24, bg2=1))):
            first = gen.sized(dataclasses.replace(base, qm=2, harq=1, harq_first=1, harq_pid=pid,
                                                  queue=pid % 8, harq_format=fmt), 0.8)
            seg = segment(first)
            if seg.zc % 2 == 0 or (first.lbrm and seg.ncb % seg.zc == 0):
                raise AssertionError(f"process {pid}: Zc {seg.zc}, Ncb {seg.ncb}")
            llr, payload = llrs(vs, first, 0.0, 2000 + pid)
            case.decode(first, llr)
            for number, rv in enumerate((2, 3)):
                again = dataclasses.replace(first, harq_first=0, rv=rv)
                before = case.codes(again)
                result = case.decode(again, llrs(vs, again, 0.0, 2100 + 10 * pid + number, payload)[0])
                received = result.blocks[0].received[2 * seg.zc:2 * seg.zc + seg.ncb]
                count, _ = columns(seg)
                kept = [j for j in range(count) if not received[j * seg.zc:(j + 1) * seg.zc].any()]
                after = case.codes(again)
                if not kept or any((before[j * seg.zc:(j + 1) * seg.zc] != after[j * seg.zc:(j + 1) * seg.zc]).any()
                                   for j in kept):
                    raise AssertionError(f"process {pid} rv {rv}: columns not received {kept} changed or none")


# first transmissions with rv 1, 2 and 3 on a process the model holds empty, each followed by a
# combining rv 0; pids 220 to 225 in format 1 (Zc 7, then Zc 30), 226 to 231 in format 2
def build_midbuffer(case):
    vs = case.vs
    pid = 220
    for fmt in (1, 2):
        for base in (Case(tbs=24, bg2=1), Case(tbs=640)):
            for rv in (1, 2, 3):
                first = gen.sized(dataclasses.replace(base, qm=2, harq=1, harq_first=1, harq_pid=pid,
                                                      rv=rv, queue=pid % 8, harq_format=fmt), 0.5)
                llr, payload = llrs(vs, first, 2.0, 3000 + pid)
                case.decode(first, llr)
                if (case.codes(first) == 0).all():
                    raise AssertionError(f"process {pid}: nothing stored")
                again = dataclasses.replace(first, harq_first=0, rv=0)
                case.decode(again, llrs(vs, again, 2.0, 3100 + pid, payload)[0])
                pid += 1


# Maximum filler, BG2 with A 104 and 168, first then combining; the filler positions must hold the
# top positive code. Pids 240 to 243 in formats 1 and 2, 244 in format 0 as the control.
def build_filler(case):
    vs = case.vs
    pid = 240
    for fmt, tbs in ((1, 104), (1, 168), (2, 104), (2, 168), (0, 104)):
        first = gen.sized(Case(tbs=tbs, bg2=1, qm=2, harq=1, harq_first=1, harq_pid=pid, queue=pid % 8,
                               harq_format=fmt), 0.6)
        seg = segment(first)
        if seg.f < 4 * seg.zc:
            raise AssertionError(f"filler {seg.f} of K {seg.k} at Zc {seg.zc}")
        llr, payload = llrs(vs, first, 0.0, 4000 + pid)
        case.decode(first, llr)
        second = dataclasses.replace(first, harq_first=0, rv=2)
        case.decode(second, llrs(vs, second, 0.0, 4100 + pid, payload)[0])
        start, stop = seg.cb_filler
        top = compand.top_code(fmt) if fmt else 127
        if not (case.codes(second)[start:stop] == top).all():
            raise AssertionError(f"format {fmt}: filler not stored as the top code")
        pid += 1


# saturated input repeated about six times, then combined again; every stored code is a top code
def build_saturated(case):
    vs = case.vs
    for fmt in (0, 1, 2):
        sat = Case(tbs=200, qm=2, g=4000, harq=1, harq_first=1, harq_pid=245 + fmt, queue=fmt,
                   harq_format=fmt)
        payload = vs.payload(sat, vs.rng(5000 + fmt))
        for salt, job in enumerate((sat, dataclasses.replace(sat, harq_first=0, rv=1))):
            job = copy.copy(job)
            llr = gen.saturated_llrs(job, payload, vs, vs.rng(5010 + 10 * fmt + salt), 0.0)
            case.decode(job, llr)
            top = compand.top_code(fmt) if fmt else 127
            if not (np.abs(case.codes(job)) == top).all():
                raise AssertionError(f"format {fmt}: saturated soft buffer holds codes below the top")


# Combining jobs over a process preloaded with codes, with the unused high bits of every column set.
# The unused pattern -2^(W-1) fills every lane of one column (Zc 7), then every lane of the last
# partial column (Zc 15, Ncb 612), then a third of the positions at random among valid codes (Zc 7).
def build_unused(case):
    vs = case.vs
    rng = vs.rng(6000)
    pid = 250
    for fmt in (1, 2):
        w = compand.WIDTH[fmt]
        unused = -(1 << (w - 1))
        top = compand.top_code(fmt)
        for layout in ("column", "last column", "mixed"):
            if layout == "last column":
                job = Case(tbs=304, lbrm=1, tbs_lbrm=408)
            else:
                job = Case(tbs=24, bg2=1)
            job = gen.sized(dataclasses.replace(job, qm=2, harq=1, harq_first=0, harq_pid=pid, rv=0,
                                                queue=pid % 8, harq_format=fmt), 0.5)
            seg = segment(job)
            count, last = columns(seg)
            if (w * seg.zc) % 8 == 0:
                raise AssertionError(f"process {pid}: Zc {seg.zc} columns have no unused high bits")
            codes = rng.integers(-top, top + 1, seg.ncb)
            if layout == "column":
                codes[seg.zc:2 * seg.zc] = unused
            elif layout == "last column":
                if last == seg.zc:
                    raise AssertionError(f"process {pid}: Ncb {seg.ncb} is a multiple of Zc {seg.zc}")
                codes[(count - 1) * seg.zc:] = unused
            else:
                codes[rng.random(seg.ncb) < 1 / 3] = unused
            preload = pack_codes(fmt, codes, seg.ncb, seg.zc, pad=True)
            if not (compand.unpack(fmt, preload, seg.ncb, seg.zc)[codes == unused] == -compand.expand(
                    fmt, [top])[0]).all():
                raise AssertionError("the unused pattern does not read as the top negative value")
            case.decode(job, llrs(vs, job, 1.0, 6100 + pid)[0], preload=preload)
            stored = case.store.raw(pid, 0, seg.ncb, seg.zc, fmt)
            if (case.codes(job) == unused).any() or stored != pack_codes(fmt, case.codes(job), seg.ncb,
                                                                         seg.zc):
                raise AssertionError(f"process {pid}: the unused pattern or a high bit was written back")
            pid += 1


# Two processes through the format changes 0 to 1 to 2 to 0 to 2, a first and a combining
# transmission in each, the whole process compared after every job (pid 260 at Zc 15 with a last
# partial column, pid 261 at Zc 7). Pid 262 is one first transmission at Zc 30 in format 1 and in
# format 2, whose S (1,536 and 1,024 bytes) a HARQ_STRIDE of 1,024 tells apart.
def build_format_change(case):
    vs = case.vs
    bases = (Case(tbs=304, lbrm=1, tbs_lbrm=408, harq_pid=260, queue=1),
             Case(tbs=24, bg2=1, harq_pid=261, queue=2))
    for step, fmt in enumerate((0, 1, 2, 0, 2)):
        for base in bases:
            first = gen.sized(dataclasses.replace(base, qm=2, harq=1, harq_first=1, harq_format=fmt), 0.5)
            llr, payload = llrs(vs, first, 0.0, 7000 + 10 * step + base.harq_pid)
            case.decode(first, llr, image=True)
            again = dataclasses.replace(first, harq_first=0, rv=2)
            case.decode(again, llrs(vs, again, 0.0, 7500 + 10 * step + base.harq_pid, payload)[0],
                        image=True)
    for fmt, stride in ((1, 1536), (2, 1024)):
        job = gen.sized(Case(tbs=640, qm=2, harq=1, harq_first=1, harq_pid=262, queue=3,
                             harq_format=fmt), 0.75)
        seg = segment(job)
        if compand.soft_stride(fmt, seg.ncb, seg.zc) != stride:
            raise AssertionError(f"format {fmt}: S {compand.soft_stride(fmt, seg.ncb, seg.zc)}")
        case.decode(job, llrs(vs, job, 3.0, 7900 + fmt)[0])


# faults of the code, each of which must change what the ports show for at least one job

def unused_as(value):
    def expand(fmt, codes):
        w = compand.width(fmt)
        raw = np.asarray(codes, dtype=np.int64) & ((1 << w) - 1)
        out = original_expand(fmt, codes)
        if fmt:
            out = np.where(raw == 1 << (w - 1), value(fmt), out)
        return out
    return expand


def extended_top(fmt):
    # the unused magnitude 2^(W-1) taken through the top segment
    first_code, first_value, shift = compand.SEGMENTS[fmt][-1]
    return max(-128, -(first_value + ((compand.top_code(fmt) + 1 - first_code) << shift)))


def compress_with(rounding, saturate=True):
    def compress(fmt, values):
        if fmt == 0:
            return original_compress(fmt, values)
        x = np.asarray(values, dtype=np.int64)
        magnitude = np.minimum(np.abs(x), 127)
        table = np.array(compand.SEGMENTS[fmt])
        index = np.zeros(x.shape, dtype=np.int64)
        for i, segment in enumerate(compand.SEGMENTS[fmt][1:], start=1):
            index[magnitude >= segment[1]] = i
        first_code, first_value, shift = table[index, 0], table[index, 1], table[index, 2]
        code = first_code + ((magnitude - first_value + rounding(shift)) >> shift)
        if saturate:
            code = np.minimum(code, compand.top_code(fmt))
        code = np.where(x < 0, -code, code)
        w = compand.width(fmt)
        return (code + (1 << (w - 1))) % (1 << w) - (1 << (w - 1))
    return compress


original_expand = compand.expand
original_compress = compand.compress

FAULTS = (
    ("unused pattern read as 0", "expand", unused_as(lambda fmt: 0)),
    ("unused pattern read through the top segment", "expand", unused_as(extended_top)),
    ("compression truncates", "compress", compress_with(lambda shift: 0)),
    ("compression rounds ties toward zero", "compress",
     compress_with(lambda shift: np.maximum((1 << shift) // 2 - 1, 0))),
    ("compression wraps past the top code", "compress", compress_with(lambda shift: (1 << shift) >> 1,
                                                                      saturate=False)),
)


def check_faults(case):
    for name, attr, fault in FAULTS:
        store = jobmodel.HarqStore()
        differ = 0
        with contextlib.ExitStack() as stack:
            stack.enter_context(mock.patch.object(compand, attr, fault))
            for job, llr, preload, expected in case.entries:
                if preload is not None:
                    store.memory[job.harq_pid] = bytearray(preload)
                result = jobmodel.decode_job(job, llr, b"", case.vs.regs, store)
                differ += observed(store, job, result) != expected
        print(f"  {name:48s} {differ:3d} of {len(case.entries)} jobs differ")
        if differ == 0:
            raise AssertionError(f"compand.vec: no job shows the fault '{name}'")


def build(vs):
    case = CaseFile(vs)
    for builder in (build_combine, build_third, build_midbuffer, build_filler, build_saturated,
                    build_unused, build_format_change):
        builder(case)
    check_faults(case)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.compand_cases")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    gen.write_sets("dv.model.compand_cases", argv, args.out, SEED, [build])


if __name__ == "__main__":
    main()
