import dataclasses
import math

from . import code

# k0 numerators of the redundancy versions, over 66 (bg 1) or 50 (bg 2)
K0_NUMERATOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
# the first two columns are punctured
NCB_COLS = {bg: code.COLS[bg] - 2 for bg in (1, 2)}


@dataclasses.dataclass
class Segmentation:
    bg: int
    a: int
    tb_crc: str
    l_tb: int
    b: int
    c: int
    kprime: int
    payload_per_block: int
    zc: int
    set_idx: int
    k: int
    f: int
    n: int
    ncb: int

    @property
    def block_crc(self):
        return "24B" if self.c > 1 else self.tb_crc

    @property
    def filler_start(self):
        return self.kprime

    @property
    def cb_filler(self):
        # filler range in circular-buffer coordinates
        return self.kprime - 2 * self.zc, self.k - 2 * self.zc


def kb_of(bg, b):
    if bg == 1:
        return 22
    if b > 640:
        return 10
    if b > 560:
        return 9
    if b > 192:
        return 8
    return 6


def segment(a, bg, lbrm=False, tbs_lbrm=0):
    if a > 3824:
        tb_crc, l_tb = "24A", 24
    else:
        tb_crc, l_tb = "16", 16
    b = a + l_tb
    kcb = code.KCB[bg]
    if b <= kcb:
        c = 1
        b_prime = b
    else:
        c = math.ceil(b / (kcb - 24))
        b_prime = b + 24 * c
    # uneven B over C leaves zero padding at the end of the last block
    kprime = math.ceil(b_prime / c)
    payload_per_block = kprime - 24 if c > 1 else b
    kb = kb_of(bg, b)
    zc = min(z for z in code.lifting_sizes() if kb * z >= kprime)
    k = code.INFO_COLS[bg] * zc
    n = NCB_COLS[bg] * zc
    ncb = n
    if lbrm:
        ncb = min(n, (3 * tbs_lbrm) // (2 * c))
    return Segmentation(bg=bg, a=a, tb_crc=tb_crc, l_tb=l_tb, b=b, c=c, kprime=kprime,
                        payload_per_block=payload_per_block, zc=zc, set_idx=code.set_index(zc),
                        k=k, f=k - kprime, n=n, ncb=ncb)


def descriptor_error(seg, g, qm, layers, harq=False, harq_stride=0):
    """Block-level rules of descriptor validation, checked after segmentation."""
    if g // (qm * layers) < seg.c:
        return "a block gets E_r = 0"
    if seg.ncb <= seg.k - 2 * seg.zc:
        return "Ncb ends at or before the end of the filler range"
    if harq and seg.c * (-(-seg.ncb // 64) * 64) > harq_stride:
        return "C S exceeds HARQ_STRIDE"
    return None


def block_lengths(g, c, qm, layers):
    unit = qm * layers
    symbols = g // unit
    lengths = []
    for r in range(c):
        if r <= c - (symbols % c) - 1:
            lengths.append(unit * (symbols // c))
        else:
            lengths.append(unit * -(-symbols // c))
    return lengths


def start_position(seg, rv):
    numerator = K0_NUMERATOR[seg.bg][rv]
    return (numerator * seg.ncb) // (NCB_COLS[seg.bg] * seg.zc) * seg.zc
