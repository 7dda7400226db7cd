import argparse
import dataclasses

import numpy as np

from . import gen, job as jobmodel, params

SEED = 6000
LANES = 32

# harq_first of each transmission in a chain on one process
CHAIN_SHAPES = ((1, 0), (1, 0, 0), (1, 0, 1, 0))


def chain_snr(job, rng):
    rate = params.segment(job.tbs, job.bg).b / job.g
    return float(10 * np.log10(max(rate, 0.05)) + rng.uniform(-2.0, 2.5))


def build_chains(vs, name, count, salt0):
    rng = vs.rng(salt0)
    store = jobmodel.HarqStore()
    for chain in range(count):
        base = gen.random_job(rng, LANES, chain)
        base.csi = 0
        base.harq, base.harq_pid = 1, 1000 + chain
        snr = chain_snr(base, rng)
        payload = vs.payload(base, vs.rng(salt0 + 100 + chain))
        for step, first in enumerate(CHAIN_SHAPES[chain % len(CHAIN_SHAPES)]):
            rv = 0 if step == 0 else int(rng.integers(0, 4))
            member = dataclasses.replace(base, harq_first=first, rv=rv)
            llr, _ = gen.channel_llrs(vs, member, snr, salt0 + 1000 + 10 * chain + step, payload)
            gen.harq_decode(vs, name, member, llr, store)


def build_plain(vs, name, count, salt0):
    rng = vs.rng(salt0)
    for index in range(count):
        job = gen.random_job(rng, LANES, index)
        kind = "fading_csi" if job.csi else str(rng.choice(["awgn", "awgn", "fading_nocsi"]))
        rate = params.segment(job.tbs, job.bg).b / job.g
        snr = float(10 * np.log10(max(rate, 0.05)) + rng.uniform(0.0, 6.0) + (5 if "fading" in kind else 0))
        vs.channel_decode(name, job, kind, snr, salt0 + 1 + index)


def build_encodes(vs, name, count, salt0):
    rng = vs.rng(salt0)
    for index in range(count):
        vs.encode(name, gen.random_job(rng, LANES, index), salt0 + 1 + index)


def build(vs):
    build_chains(vs, "stress.vec", 18, 100)
    build_plain(vs, "stress.vec", 32, 5000)
    build_encodes(vs, "stress.vec", 16, 9000)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.stress_cases")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    gen.write_sets("dv.model.stress_cases", argv, args.out, SEED, [build])


if __name__ == "__main__":
    main()
