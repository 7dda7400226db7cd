import argparse
import dataclasses

import numpy as np

from . import gen, job as jobmodel, params

SEED = 6000
LANES = 32

# harq_first of each transmission in a chain on one process
CHAIN_SHAPES = ((1, 0), (1, 0, 0), (1, 0, 1, 0))

FILES = {"full": "stress.vec", "bare": "stress_bare.vec", "noretry": "stress_noretry.vec"}


def chain_snr(job, rng):
    rate = params.segment(job.tbs, job.bg).b / job.g
    return float(10 * np.log10(max(rate, 0.05)) + rng.uniform(-2.0, 2.5))


# A build without retry refuses a RETRY job, so the same job is also posted with RETRY clear, and
# a block that the full build would retry ends after its first attempt.
def twin(job, build):
    if build.retry or not job.retry:
        return None
    clear = dataclasses.replace(job, retry=0)
    return None if build.unsupported(clear) else clear


def build_chains(vs, name, count, salt0, build):
    rng = vs.rng(salt0)
    store = jobmodel.HarqStore()
    for chain in range(count):
        base = gen.random_job(rng, LANES, chain)
        base.csi = 0
        base.harq, base.harq_pid = 1, 1000 + chain
        snr = chain_snr(base, rng)
        payload = vs.payload(base, vs.rng(salt0 + 100 + chain))
        members = []
        for step, first in enumerate(CHAIN_SHAPES[chain % len(CHAIN_SHAPES)]):
            rv = 0 if step == 0 else int(rng.integers(0, 4))
            member = dataclasses.replace(base, harq_first=first, rv=rv)
            llr, _ = gen.channel_llrs(vs, member, snr, salt0 + 1000 + 10 * chain + step, payload)
            members.append((member, llr))

        if build.harq_job(base):
            for member, llr in members:
                gen.harq_decode(vs, name, member, llr, store)
            continue

        # A refused job never touches its process, so each one follows its twin on the same
        # process and the twins combine as if it had never been posted.
        for member, llr in members:
            if twin(base, build) is not None:
                gen.harq_decode(vs, name, twin(member, build), llr, store)
            vs.refused(name, member, llr)


def build_plain(vs, name, count, salt0, build):
    rng = vs.rng(salt0)
    for index in range(count):
        job = gen.random_job(rng, LANES, index)
        kind = "fading_csi" if job.csi else str(rng.choice(["awgn", "awgn", "fading_nocsi"]))
        rate = params.segment(job.tbs, job.bg).b / job.g
        snr = float(10 * np.log10(max(rate, 0.05)) + rng.uniform(0.0, 6.0) + (5 if "fading" in kind else 0))
        if not build.unsupported(job):
            vs.channel_decode(name, job, kind, snr, salt0 + 1 + index)
            continue
        channel_rng = vs.rng(salt0 + 1 + index)
        llr, csi = vs.llrs(job, vs.payload(job, channel_rng), kind, snr, channel_rng)
        vs.refused(name, job, llr, csi)
        if twin(job, build) is not None:
            vs.decode(name, twin(job, build), llr, csi)


def build_encodes(vs, name, count, salt0, build):
    rng = vs.rng(salt0)
    for index in range(count):
        job = dataclasses.replace(gen.random_job(rng, LANES, index), op=2)
        if not build.unsupported(job):
            vs.encode(name, job, salt0 + 1 + index)
            continue
        vs.refused(name, job, vs.payload(job, vs.rng(salt0 + 1 + index)))
        if twin(job, build) is not None:
            vs.encode(name, twin(job, build), salt0 + 1 + index)


def builder(build_name):
    build = jobmodel.BUILDS[build_name]
    name = FILES[build_name]

    def build_set(vs):
        build_chains(vs, name, 18, 100, build)
        build_plain(vs, name, 32, 5000, build)
        build_encodes(vs, name, 16, 9000, build)
    return build_set


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.stress_cases")
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=sorted(FILES), default="full")
    args = parser.parse_args(argv)
    gen.write_sets("dv.model.stress_cases", argv, args.out, SEED, [builder(args.build)])


if __name__ == "__main__":
    main()
