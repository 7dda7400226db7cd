import dataclasses

import numpy as np

from . import code, compand, crc, decoder, encoder, params, ratematch

SOFT_MAX = 127
REPORT_ITER_MASK = 0x3F
STATUS_OK = 0x00
STATUS_TB_CRC_FAIL = 0x01
STATUS_UNSUPPORTED = 0x11


@dataclasses.dataclass
class Job:
    op: int = 1
    queue: int = 0
    bg2: int = 0
    rv: int = 0
    qm: int = 2
    layers: int = 1
    early_term: int = 1
    retry: int = 0
    csi: int = 0
    harq: int = 0
    harq_first: int = 0
    report: int = 0
    offset_override: int = 0
    offset: int = 0
    retry_offset_override: int = 0
    retry_offset: int = 0
    lbrm: int = 0
    tbs_lbrm: int = 0
    max_iter: int = 8
    scale: int = 256
    harq_pid: int = 0
    tag: int = 0
    tbs: int = 0
    g: int = 0
    # HARQ_FORMAT register value sampled at dispatch, not a descriptor field
    harq_format: int = 0

    @property
    def bg(self):
        return 2 if self.bg2 else 1


@dataclasses.dataclass(frozen=True)
class Build:
    encoder: bool = True
    harq: bool = True
    retry: bool = True

    def unsupported(self, job):
        """The job asks for a unit that the build leaves out, so it completes unsupported."""
        return ((job.op == 2 and not self.encoder) or (bool(job.harq) and not self.harq)
                or (bool(job.retry) and not self.retry))

    def harq_job(self, job):
        """A decode job with HARQ set that the build does not refuse. Only such a job reads or
        writes its soft buffer, holds its process and enters it in the invalid-process table."""
        return job.op == 1 and bool(job.harq) and not self.unsupported(job)


# the shipped default build and the two option builds of the top-level testbench
BUILDS = {"full": Build(), "bare": Build(encoder=False, harq=False), "noretry": Build(retry=False)}


@dataclasses.dataclass
class Registers:
    offset_bg1: int = 2
    retry_offset_bg1: int = 3
    offset_bg2: int = 3
    retry_offset_bg2: int = 2

    def offsets(self, job):
        if job.bg == 1:
            default, retry = self.offset_bg1, self.retry_offset_bg1
        else:
            default, retry = self.offset_bg2, self.retry_offset_bg2
        offset = job.offset if job.offset_override else default
        retry = job.retry_offset if job.retry_offset_override else retry
        return offset, retry


@dataclasses.dataclass
class BlockResult:
    r: int
    e: int
    k0: int
    start: int
    llr: np.ndarray
    csi: np.ndarray
    channel: np.ndarray
    received: np.ndarray
    bank: np.ndarray
    written: list
    top_col: int
    layers: list
    hard: np.ndarray
    iterations: int
    syndrome_ok: bool
    crc_ok: bool
    retried: bool
    first_attempt: object = None
    soft: np.ndarray = None

    def report_word(self):
        return ((self.iterations & REPORT_ITER_MASK) | (int(self.syndrome_ok) << 8)
                | (int(self.crc_ok) << 9) | (int(self.retried) << 10))


@dataclasses.dataclass
class DecodeResult:
    seg: params.Segmentation
    blocks: list
    payload: bytes
    reports: list
    status: int
    tb_crc_ok: bool
    blocks_failed: int
    retry_used: bool
    iter_max: int
    iter_total: int


def to_signed(data):
    values = np.frombuffer(bytes(data), dtype=np.int8).astype(np.int64)
    return np.maximum(values, -127)


def front_end(x, scale, gain):
    v = np.asarray(x, dtype=np.int64) * int(scale) * np.asarray(gain, dtype=np.int64)
    mag = np.minimum((np.abs(v) + (1 << 13)) >> 14, 31)
    return np.where(v < 0, -mag, mag).astype(np.int32)


def pack_bits(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def unpack_bits(data, count):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))[:count]


class HarqStore:
    """Soft-buffer bytes of every process from its base.

    Block r of a job is placed at r S and holds its D packed bytes, both for the job's own Ncb, Zc
    and format. A read unpacks with the reading job's format, so a buffer written in another
    format reads as the hardware would read it. A byte that no job has written reads as 0, so a
    test that lets a combining job read one must clear the process's buffer in memory first.
    """

    def __init__(self):
        self.memory = {}

    @staticmethod
    def _lanes(ncb, zc, fmt):
        # the format 0 layout is the same for every Zc
        if zc is None:
            if fmt:
                raise ValueError(f"HARQ format {fmt} needs the lifting size")
            return ncb
        return zc

    def raw(self, pid, r, ncb, zc=None, fmt=0):
        zc = self._lanes(ncb, zc, fmt)
        start = r * compand.soft_stride(fmt, ncb, zc)
        size = compand.block_bytes(fmt, ncb, zc)
        return bytes(self.memory.get(pid, b"")[start:start + size]).ljust(size, b"\0")

    def read(self, pid, r, ncb, zc=None, fmt=0):
        zc = self._lanes(ncb, zc, fmt)
        return compand.unpack(fmt, self.raw(pid, r, ncb, zc, fmt), ncb, zc).astype(np.int32)

    def write(self, pid, r, values, zc=None, fmt=0):
        values = np.asarray(values)
        zc = self._lanes(values.size, zc, fmt)
        if values.size and (values.min() < -128 or values.max() > 127):
            raise ValueError(f"soft value outside a byte for process {pid} block {r}")
        data = compand.pack(fmt, values, values.size, zc)
        start = r * compand.soft_stride(fmt, values.size, zc)
        memory = self.memory.setdefault(pid, bytearray())
        if len(memory) < start + len(data):
            memory.extend(bytes(start + len(data) - len(memory)))
        memory[start:start + len(data)] = data

    def image(self, pid):
        """Bytes of the process from its base to the last byte any job wrote."""
        return bytes(self.memory.get(pid, b""))


def harq_stored(store, job, seg):
    """Soft-buffer bytes of the job after it, D packed bytes per block in block order."""
    return b"".join(store.raw(job.harq_pid, r, seg.ncb, seg.zc, job.harq_format) for r in range(seg.c))


def channel_view(bank, seg):
    """What the core reads: filler forced to +127."""
    chan = bank.copy()
    chan[seg.kprime:seg.k] = SOFT_MAX
    return chan


def input_path(job, seg, llrs, gains, r, e, k0, harq_store):
    """Channel bank of one block after front end, de-selection and HARQ."""
    zc = seg.zc
    c = front_end(llrs, job.scale, gains)
    soft, received = ratematch.accumulate(c, seg, k0, job.qm)
    written_cols = np.zeros(code.COLS[job.bg], dtype=bool)
    written_cols[np.nonzero(received)[0] // zc] = True
    top = int(np.nonzero(written_cols)[0].max()) if written_cols.any() else 0

    if not job.harq:
        bank = np.where(received, soft, 0).astype(np.int32)
        return c, soft, received, bank, written_cols, top

    # harq combine over the whole circular buffer on expanded values, filler stored as the top code
    ncb = seg.ncb
    cb = slice(2 * zc, 2 * zc + ncb)
    fill_start, fill_stop = seg.cb_filler
    stored = np.zeros(ncb, dtype=np.int32)
    if not job.harq_first:
        stored = harq_store.read(job.harq_pid, r, ncb, zc, job.harq_format)
    history = np.nonzero(stored != 0)[0]
    combined = np.clip(stored + soft[cb], -SOFT_MAX, SOFT_MAX)
    combined[fill_start:min(fill_stop, ncb)] = SOFT_MAX
    harq_store.write(job.harq_pid, r, combined, zc, job.harq_format)
    bank = np.zeros_like(soft)
    bank[cb] = combined
    bank[seg.kprime:seg.k] = 0
    harq_cols = np.zeros_like(written_cols)
    harq_cols[2:(2 * zc + ncb - 1) // zc + 1] = True
    if len(history):
        top = max(top, int((history.max() + 2 * zc) // zc))
    return c, soft, received, bank, harq_cols, top


def csi_gains(job, csi_bytes):
    """Gain of every LLR of the job stream, 64 being one."""
    if not job.csi:
        return np.full(job.g, 64, dtype=np.int64)
    csi = np.frombuffer(bytes(csi_bytes), dtype=np.uint8).astype(np.int64)
    return np.maximum(csi[np.arange(job.g) // job.qm], 64)


def decode_job(job, llr_bytes, csi_bytes=None, regs=None, harq_store=None, schedule=None):
    regs = regs or Registers()
    harq_store = harq_store if harq_store is not None else HarqStore()
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    g = code.graph(job.bg, seg.zc)
    order = code.layer_order(job.bg, schedule)
    offset, retry_offset = regs.offsets(job)
    lengths = params.block_lengths(job.g, seg.c, job.qm, job.layers)
    k0 = params.start_position(seg, job.rv)
    x = to_signed(llr_bytes)
    gains_all = csi_gains(job, csi_bytes)

    blocks = []
    start = 0
    for r, e in enumerate(lengths):
        llrs = x[start:start + e]
        c, soft, received, bank, written, top = input_path(
            job, seg, llrs, gains_all[start:start + e], r, e, k0, harq_store)
        chan = channel_view(bank, seg)
        layers = decoder.active_layers(job.bg, top, order)
        outcome = decoder.decode(chan, g, layers, offset, job.max_iter, job.early_term)
        hard = outcome.hard[0]
        crc_ok = crc.check(hard[:seg.kprime], seg.block_crc)
        result = BlockResult(
            r=r, e=e, k0=k0, start=start, llr=llrs, csi=None, channel=c, received=received,
            bank=bank, written=[int(col) for col in np.nonzero(written)[0]], top_col=top,
            layers=layers, hard=hard, iterations=int(outcome.iterations[0]),
            syndrome_ok=bool(outcome.syndrome_ok[0]), crc_ok=crc_ok, retried=False, soft=soft)
        if job.retry and not result.crc_ok:
            again = decoder.decode(chan, g, layers, retry_offset, job.max_iter, job.early_term)
            result.first_attempt = (result.hard, result.iterations, result.syndrome_ok, result.crc_ok)
            result.hard = again.hard[0]
            result.iterations = int(again.iterations[0])
            result.syndrome_ok = bool(again.syndrome_ok[0])
            result.crc_ok = crc.check(result.hard[:seg.kprime], seg.block_crc)
            result.retried = True
        blocks.append(result)
        start += e

    # concatenation and tb crc
    if seg.c > 1:
        tb = np.concatenate([b.hard[:seg.kprime - 24] for b in blocks])
    else:
        tb = blocks[0].hard[:seg.b]
    tb = tb[:seg.b]
    tb_crc_ok = crc.check(tb, seg.tb_crc)
    iterations = [b.iterations for b in blocks]
    return DecodeResult(
        seg=seg, blocks=blocks, payload=pack_bits(tb[:seg.a]),
        reports=[b.report_word() for b in blocks],
        status=STATUS_OK if tb_crc_ok else STATUS_TB_CRC_FAIL, tb_crc_ok=tb_crc_ok,
        blocks_failed=sum(not b.crc_ok for b in blocks),
        retry_used=any(b.retried for b in blocks),
        iter_max=max(iterations), iter_total=sum(iterations))


def segment_payload(payload_bits, seg):
    """Information bits of every block, K each, filler as 0."""
    tb = crc.attach(payload_bits, seg.tb_crc)
    blocks = []
    per_block = seg.kprime - 24 if seg.c > 1 else seg.b
    for r in range(seg.c):
        part = np.zeros(per_block, dtype=np.uint8)
        chunk = tb[r * per_block:(r + 1) * per_block]
        part[:len(chunk)] = chunk
        if seg.c > 1:
            part = crc.attach(part, "24B")
        info = np.zeros(seg.k, dtype=np.uint8)
        info[:seg.kprime] = part
        blocks.append(info)
    return blocks


def encode_job(job, payload):
    """Coded bits of the job, packed as the output buffer."""
    seg = params.segment(job.tbs, job.bg, job.lbrm, job.tbs_lbrm)
    bits = unpack_bits(payload, job.tbs)
    lengths = params.block_lengths(job.g, seg.c, job.qm, job.layers)
    k0 = params.start_position(seg, job.rv)
    coded = []
    words = []
    for r, info in enumerate(segment_payload(bits, seg)):
        word = encoder.encode_block(info, job.bg, seg.zc)
        words.append(word)
        coded.append(ratematch.select(word, seg, k0, lengths[r], job.qm))
    coded = np.concatenate(coded)
    return seg, words, coded, pack_bits(coded)
