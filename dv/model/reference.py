import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

from . import code, params

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def py3gpp_set_matches(bg, zc):
    """Whether nrLDPCEncode picks the standard lifting-size set for this block."""
    if bg == 1:
        return True
    k = 10 * zc
    kb = 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    best, chosen = None, None
    for index, sizes in enumerate(code.lifting_sets()):
        for size in sizes:
            if kb * size >= k and (best is None or kb * size < best):
                best, chosen = kb * size, index
    return chosen == code.set_index(zc) and kb == 10


def ldpc_encode(blocks, bg, zc):
    """py3gpp encoding of a K x C block matrix with -1 filler, 2 Zc punctured columns removed.

    nrLDPCEncode chooses the lifting-size set from K with a BG2 Kb below 10 for
    K up to 640, which is not the set of clause 5.3.2, so those blocks go through
    py3gpp's own row-by-row encoder with the standard set instead.
    """
    if py3gpp_set_matches(bg, zc):
        return nrLDPCEncode(blocks, bg).astype(np.int64)
    matrix = _load_basegraph(code.set_index(zc), bg)
    out = []
    for r in range(blocks.shape[1]):
        info = np.where(blocks[:, r] < 0, 0, blocks[:, r])
        word = _encode_thangaraj(matrix, zc, info).astype(np.int64)
        word[:blocks.shape[0]][blocks[:, r] < 0] = -1
        out.append(word[2 * zc:])
    return np.stack(out, axis=1)


def transmit_bits(payload_bits, job, model_rate_match=None):
    """Coded bits of a job from py3gpp CRC, segmentation, encoding and rate matching.

    nrRateMatchLDPC has neither the limited buffer nor more than one layer, so
    those jobs use the model's rate matcher, passed in as model_rate_match.
    """
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    tb = nrCRCEncode(np.asarray(payload_bits, dtype=np.int64), seg.tb_crc)[:, 0]
    blocks = nrCodeBlockSegmentLDPC(tb, job.bg)
    coded = ldpc_encode(blocks, job.bg, seg.zc)
    if job.lbrm or job.layers != 1:
        return model_rate_match(coded, seg)
    return nrRateMatchLDPC(coded, job.g, job.rv, MODULATION[job.qm], 1).astype(np.uint8)
