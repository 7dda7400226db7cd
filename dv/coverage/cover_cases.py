import argparse

from dv.model import gen, job as jobmodel, params

SEED = 5000
CODED_LONG_G = 196_608


def tail_bytes(tbs):
    return (tbs // 8) % 64 or 64


def build(vs):
    J = jobmodel.Job

    # TB CRC that does not fit the last payload beat: 63 and 64 payload bytes there with CRC16
    for salt, tbs in enumerate((504, 512)):
        job = gen.sized(J(tbs=tbs, qm=2, rv=salt), 0.5)
        seg = params.segment(job.tbs, job.bg)
        if seg.c != 1 or seg.zc > 32 or tail_bytes(tbs) + 2 <= 64:
            raise AssertionError(f"A = {tbs} does not spill the TB CRC at 32 lanes")
        vs.encode("cover.vec", job, 100 + salt)

    # coded output of about 24 KB at Zc 32, many bursts longer than the write buffering
    job = J(tbs=672, qm=2, rv=2, g=CODED_LONG_G)
    seg = params.segment(job.tbs, job.bg)
    if seg.c != 1 or seg.zc != 32:
        raise AssertionError(f"A = {job.tbs} is not one Zc 32 block")
    vs.encode("cover_coded.vec", job, 200)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.coverage.cover_cases")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    gen.write_sets("dv.coverage.cover_cases", argv, args.out, SEED, [build])


if __name__ == "__main__":
    main()
