import dataclasses
import sys
import time

import numpy as np

from . import compand, job as jobmodel, params

# stored values of codes 0 to T, typed from the format definition
VALUES = {
    1: list(range(16)) + list(range(16, 31, 2)) + [32, 40, 48, 56] + [64, 80, 96, 112],
    2: [0, 1, 2, 4, 8, 12, 20, 28],
}
CODE_BITS = {0: 8, 1: 6, 2: 4}

# (first value, half step) of each segment
HALF_STEPS = {1: [(0, 0), (16, 1), (32, 4), (64, 8)], 2: [(0, 0), (2, 1), (4, 2), (12, 4)]}


class Tally:
    def __init__(self):
        self.counts = {}
        self.failures = []

    def expect(self, group, ok, what):
        passed, failed = self.counts.get(group, (0, 0))
        self.counts[group] = (passed + bool(ok), failed + (not ok))
        if not ok:
            self.failures.append(f"{group}: {what}")

    def summary(self):
        for group, (passed, failed) in self.counts.items():
            print(f"{group:28s} {passed:6d} passed, {failed} failed")
        for failure in self.failures[:40]:
            print("MISMATCH", failure)
        passed = sum(p for p, _ in self.counts.values())
        failed = len(self.failures)
        if passed + failed == 0:
            print("FAIL: no checks made")
            return 1
        print(f"{'PASS' if failed == 0 else 'FAIL'}: {passed} passed, {failed} failed")
        return 1 if failed else 0


def nearest(fmt, x):
    # nearest stored magnitude, ties to the larger one
    table = VALUES[fmt]
    m = abs(x)
    best = min(table, key=lambda v: (abs(v - m), -v))
    return best if x >= 0 else -best


def check_codes(tally):
    for fmt in (1, 2):
        w = CODE_BITS[fmt]
        top = (1 << (w - 1)) - 1
        table = VALUES[fmt]
        tally.expect("value list", len(table) == top + 1 and compand.top_code(fmt) == top, f"format {fmt}")

        # every code, as a signed value and as its w-bit pattern with noise above it
        codes = np.arange(-(1 << (w - 1)), top + 1)
        values = compand.expand(fmt, codes)
        patterns = (codes & ((1 << w) - 1)) | (np.arange(codes.size) % 4 << w)
        tally.expect("expand high bits ignored", np.array_equal(compand.expand(fmt, patterns), values),
                     f"format {fmt}")
        for c, v in zip(codes.tolist(), values.tolist()):
            if c == -(1 << (w - 1)):
                tally.expect("unused pattern", v == -table[top], f"format {fmt} reads {v}")
                continue
            want = table[abs(c)] if c >= 0 else -table[abs(c)]
            tally.expect("expand against list", v == want, f"format {fmt} code {c} gives {v}, not {want}")
            back = int(compand.compress(fmt, [v])[0])
            tally.expect("compress of expand", back == c, f"format {fmt} code {c} returns {back}")
            if c > 0:
                tally.expect("expand symmetry", int(compand.expand(fmt, [-c])[0]) == -v, f"format {fmt} code {c}")
        tally.expect("zero exact", int(compand.expand(fmt, [0])[0]) == 0, f"format {fmt} expand")


def check_values(tally):
    for fmt in (1, 2):
        top = compand.top_code(fmt)
        limit = VALUES[fmt][-1]
        xs = np.arange(-128, 128)
        codes = compand.compress(fmt, xs)
        back = compand.expand(fmt, codes)
        for x, c, v in zip(xs.tolist(), codes.tolist(), back.tolist()):
            tally.expect("code range", -top <= c <= top, f"format {fmt} value {x} gives code {c}")
            tally.expect("zero exact", (c == 0) == (x == 0), f"format {fmt} value {x} gives code {c}")
            if abs(x) > limit:
                want = top if x > 0 else -top
                tally.expect("saturation", c == want, f"format {fmt} value {x} gives code {c}")
                continue
            half = [h for a, h in HALF_STEPS[fmt] if a <= abs(x)][-1]
            tally.expect("half-step bound", abs(v - x) <= half, f"format {fmt} value {x} reads {v}")
            tally.expect("nearest value", v == nearest(fmt, x), f"format {fmt} value {x} reads {v}")
            if -127 <= x <= 127:
                tally.expect("compress symmetry", int(compand.compress(fmt, [-x])[0]) == -c,
                             f"format {fmt} value {x}")

    # format 0 is the identity, and -128 stays -128
    xs = np.arange(-128, 128)
    tally.expect("format 0 identity", np.array_equal(compand.compress(0, xs), xs), "compress")
    tally.expect("format 0 identity", np.array_equal(compand.expand(0, xs), xs), "expand")
    tally.expect("format 0 identity", np.array_equal(compand.expand(0, xs & 0xFF), xs), "expand of byte patterns")
    for bad in (3, -1):
        try:
            compand.compress(bad, [0])
            refused = False
        except ValueError:
            refused = True
        tally.expect("format 3 refused", refused, f"format {bad}")


def reference_pack(fmt, values, ncb, zc):
    # bit by bit, column j at j B(Zc), position k at bits W k to W k + W - 1
    w = CODE_BITS[fmt]
    codes = [int(c) & ((1 << w) - 1) for c in compand.compress(fmt, values)]
    columns = -(-ncb // zc)
    stride = -(-w * zc // 8)
    last = ncb - (columns - 1) * zc
    out = bytearray((columns - 1) * stride + -(-w * last // 8))
    for position, code in enumerate(codes):
        j, k = divmod(position, zc)
        for bit in range(w):
            if code >> bit & 1:
                offset = j * stride * 8 + w * k + bit
                out[offset // 8] |= 1 << (offset % 8)
    return bytes(out), [stride] * (columns - 1) + [-(-w * last // 8)]


def check_layout(tally, rng):
    for fmt in (0, 1, 2):
        w = CODE_BITS[fmt]
        for zc in (2, 3, 5, 7, 15, 64, 384):
            for ncb in sorted({zc, 3 * zc, 3 * zc + 1, 5 * zc - 1, 7 * zc + zc // 2 + 1, 25, 1}):
                what = f"format {fmt} Zc {zc} Ncb {ncb}"
                values = rng.integers(-128, 128, ncb)
                data = compand.pack(fmt, values, ncb, zc)
                want, column_sizes = reference_pack(fmt, values, ncb, zc)
                tally.expect("pack bytes", data == want, what)
                tally.expect("block bytes", compand.block_bytes(fmt, ncb, zc) == len(want) == sum(column_sizes), what)
                tally.expect("soft stride", compand.soft_stride(fmt, ncb, zc) == -(-len(want) // 64) * 64, what)
                last = ncb - (len(column_sizes) - 1) * zc
                mine = [compand.column_bytes(fmt, zc)] * (len(column_sizes) - 1) + [compand.column_bytes(fmt, last)]
                tally.expect("column bytes", mine == column_sizes, what)
                unpacked = compand.unpack(fmt, data, ncb, zc)
                tally.expect("round trip", np.array_equal(unpacked, compand.expand(fmt, compand.compress(fmt, values))),
                             what)
                if fmt == 0:
                    tally.expect("format 0 layout", data == values.astype(np.int8).tobytes()
                                 and compand.soft_stride(0, ncb, zc) == -(-ncb // 64) * 64, what)

                # unused high bits of each column set to one are ignored on read
                noisy = bytearray(data)
                start = 0
                for j, size in enumerate(column_sizes):
                    lanes = zc if j < len(column_sizes) - 1 else ncb - j * zc
                    spare = 8 * size - w * lanes
                    if spare:
                        noisy[start + size - 1] |= (0xFF << (8 - spare)) & 0xFF
                    start += size
                tally.expect("unused bits ignored", np.array_equal(compand.unpack(fmt, bytes(noisy), ncb, zc), unpacked),
                             what)

    # worked example, Zc 7 and Ncb 25 in the 6-bit format
    sizes = reference_pack(1, np.zeros(25), 25, 7)[1]
    tally.expect("worked example", sizes == [6, 6, 6, 3] and compand.column_bytes(1, 7) == 6
                 and compand.column_bytes(1, 4) == 3, f"column bytes {sizes}")
    tally.expect("worked example", compand.block_bytes(1, 25, 7) == 21, f"D {compand.block_bytes(1, 25, 7)}")
    tally.expect("worked example", compand.soft_stride(1, 25, 7) == 64, f"S {compand.soft_stride(1, 25, 7)}")

    # format 0 sizes across every Ncb a set of lifting sizes gives
    for zc in (2, 7, 64, 384):
        for ncb in range(1, 70 * zc, max(1, zc // 3)):
            tally.expect("format 0 D and S", compand.block_bytes(0, ncb, zc) == ncb
                         and compand.soft_stride(0, ncb, zc) == -(-ncb // 64) * 64, f"Zc {zc} Ncb {ncb}")


def check_store(tally, rng):
    # a first transmission and a combining job on one process in each format
    for fmt in (0, 1, 2):
        store = jobmodel.HarqStore()
        first = jobmodel.Job(tbs=320, qm=2, g=900, harq=1, harq_first=1, harq_pid=4, harq_format=fmt)
        second = dataclasses.replace(first, harq_first=0, rv=2)
        seg = params.segment(first.tbs, first.bg)
        zc, ncb = seg.zc, seg.ncb
        cb = slice(2 * zc, 2 * zc + ncb)
        size = compand.block_bytes(fmt, ncb, zc)
        one = jobmodel.decode_job(first, rng.integers(-90, 91, first.g).astype(np.int8).tobytes(), harq_store=store)
        held = compand.unpack(fmt, jobmodel.harq_stored(store, first, seg), ncb, zc)
        two = jobmodel.decode_job(second, rng.integers(-90, 91, second.g).astype(np.int8).tobytes(), harq_store=store)
        data = jobmodel.harq_stored(store, second, seg)
        what = f"format {fmt}"

        filler = np.zeros(ncb, dtype=bool)
        filler[seg.cb_filler[0]:min(seg.cb_filler[1], ncb)] = True
        soft = [np.where(b.received, b.soft, 0)[cb] for b in (one.blocks[0], two.blocks[0])]
        want = np.where(filler, 127, np.clip(held + soft[1], -127, 127))
        tally.expect("store combine", np.array_equal(two.blocks[0].bank[cb][~filler], want[~filler]), what)
        tally.expect("store bytes", len(data) == size and data == compand.pack(fmt, want, ncb, zc), what)
        top = compand.expand(fmt, [compand.top_code(fmt)])[0]
        tally.expect("store filler", filler.any() and (compand.unpack(fmt, data, ncb, zc)[filler] == top).all(), what)
        tally.expect("store first", np.array_equal(held, compand.expand(fmt, compand.compress(
            fmt, np.where(filler, 127, np.clip(soft[0], -127, 127))))), what)
        tally.expect("store image", store.image(4) == data, what)


def main():
    start = time.time()
    rng = np.random.default_rng(11)
    tally = Tally()
    check_codes(tally)
    check_values(tally)
    check_layout(tally, rng)
    check_store(tally, rng)
    print(f"{time.time() - start:.1f} s")
    return tally.summary()


if __name__ == "__main__":
    sys.exit(main())
