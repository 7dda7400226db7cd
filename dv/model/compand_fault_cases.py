import argparse
import dataclasses

import numpy as np

from . import gen, job as jobmodel, params, stress_cases

SEED = 7000
LANES = 32
SMALL = "compand_faults.vec"
LARGE = "compand_faults_large.vec"
FORMATS = (0, 1, 2)

# The testbench finds each directed case by its process number.
PAIR_PID = 80
OTHER_PID = 90
BEATS_PID = 100
BEATS_SMALL_ZC_PID = 110

# HARQ_FORMAT of each random epoch, no two neighbours alike so that the testbench can split the
# jobs at every change; epochs share one pool of processes
EPOCH_FORMATS = (1, 2, 0, 2, 1, 0, 1)
EPOCH_CHAINS = 5
EPOCH_PLAIN = 2
RANDOM_PIDS = range(300, 310)


def with_format(job, fmt):
    return dataclasses.replace(job, harq_format=fmt)


def build_pairs(vs, store):
    J = jobmodel.Job

    # one payload and one set of LLRs in every format, a first transmission then rv 2
    first = gen.sized(J(tbs=640, qm=2, harq=1, harq_first=1, report=1), 0.5)
    llr1, payload = gen.channel_llrs(vs, first, 1.0, 100)
    second = dataclasses.replace(first, harq_first=0, rv=2)
    llr2, _ = gen.channel_llrs(vs, second, 1.0, 101, payload)
    other = gen.sized(J(tbs=600, qm=4, harq=1, harq_first=1, report=1), 0.5)
    llr3, _ = gen.channel_llrs(vs, other, 3.0, 102)
    for fmt in FORMATS:
        pid = PAIR_PID + fmt
        gen.harq_decode(vs, SMALL, with_format(dataclasses.replace(first, harq_pid=pid), fmt), llr1, store)
        gen.harq_decode(vs, SMALL, with_format(dataclasses.replace(second, harq_pid=pid), fmt), llr2, store)
        gen.harq_decode(vs, SMALL, with_format(dataclasses.replace(other, harq_pid=OTHER_PID + fmt), fmt),
                        llr3, store)


def build_random(vs, store):
    rng = vs.rng(200)
    index = 0
    for epoch, fmt in enumerate(EPOCH_FORMATS):
        pids = rng.choice(np.array(RANDOM_PIDS), EPOCH_CHAINS, replace=False)
        for chain, pid in enumerate(pids):
            base = gen.random_job(rng, LANES, index)
            index += 1
            base.csi = 0
            base.harq, base.harq_pid = 1, int(pid)
            base = with_format(base, fmt)
            snr = stress_cases.chain_snr(base, rng)
            payload = vs.payload(base, vs.rng(1000 + 10 * epoch + chain))
            shape = stress_cases.CHAIN_SHAPES[int(rng.integers(0, len(stress_cases.CHAIN_SHAPES)))]
            for step, first in enumerate(shape):
                rv = 0 if step == 0 else int(rng.integers(0, 4))
                member = dataclasses.replace(base, harq_first=first, rv=rv)
                llr, _ = gen.channel_llrs(vs, member, snr, 2000 + 100 * epoch + 10 * chain + step, payload)
                gen.harq_decode(vs, SMALL, member, llr, store)

        # jobs without HARQ ride along, on a process number of the pool so the testbench keeps them
        for plain in range(EPOCH_PLAIN):
            job = gen.random_job(rng, LANES, index)
            index += 1
            job.csi = 0
            job.harq_pid = int(rng.choice(np.array(RANDOM_PIDS)))
            job = with_format(job, fmt)
            snr = stress_cases.chain_snr(job, rng) + 3.0
            vs.channel_decode(SMALL, job, "awgn", snr, 3000 + 10 * epoch + plain)


# BG1 at Zc 384 in every format, and at Zc 64 in format 1 with a full and a limited buffer and in
# format 0 for comparison
def build_beats(vs, store):
    J = jobmodel.Job
    first = gen.sized(J(tbs=8424, qm=2, harq=1, harq_first=1, report=1, max_iter=8), 0.6)
    llr1, payload = gen.channel_llrs(vs, first, 6.0, 400)
    second = dataclasses.replace(first, harq_first=0, rv=2)
    llr2, _ = gen.channel_llrs(vs, second, 6.0, 401, payload)
    for fmt in FORMATS:
        pid = BEATS_PID + fmt
        gen.harq_decode(vs, LARGE, with_format(dataclasses.replace(first, harq_pid=pid), fmt), llr1, store)
        gen.harq_decode(vs, LARGE, with_format(dataclasses.replace(second, harq_pid=pid), fmt), llr2, store)

    for salt, (fmt, tbs_lbrm) in enumerate(((1, 0), (1, 2000), (0, 0))):
        base = J(tbs=1320, qm=2, harq=1, harq_first=1, report=1, lbrm=int(tbs_lbrm != 0), tbs_lbrm=tbs_lbrm)
        first = with_format(gen.sized(base, 0.6), fmt)
        seg = params.segment(first.tbs, first.bg, first.lbrm, first.tbs_lbrm)
        if seg.zc != 64 or seg.c != 1:
            raise AssertionError(f"{first} is not one block at Zc 64")
        if params.descriptor_error(seg, first.g, first.qm, first.layers, True, gen.HARQ_STRIDE) is not None:
            raise AssertionError(f"{first} is refused by descriptor validation")
        pid = BEATS_SMALL_ZC_PID + salt
        llr1, payload = gen.channel_llrs(vs, first, 6.0, 410 + 2 * salt)
        second = dataclasses.replace(first, harq_first=0, rv=2)
        llr2, _ = gen.channel_llrs(vs, second, 6.0, 411 + 2 * salt, payload)
        gen.harq_decode(vs, LARGE, dataclasses.replace(first, harq_pid=pid), llr1, store)
        gen.harq_decode(vs, LARGE, dataclasses.replace(second, harq_pid=pid), llr2, store)


def build_all(vs):
    store = jobmodel.HarqStore()
    build_pairs(vs, store)
    build_random(vs, store)
    build_beats(vs, store)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.compand_fault_cases")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    gen.write_sets("dv.model.compand_fault_cases", argv, args.out, SEED, [build_all])


if __name__ == "__main__":
    main()
