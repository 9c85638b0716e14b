"""Expected completion of one job: ``expected_result(desc, read_mem, cfg)``.

The model predicts the result of a job that meets no AXI error and is not aborted. Fields the
specification leaves open are ``None`` (not predicted); see the compress and inflate modules.
"""

from dataclasses import dataclass, field
from typing import Callable, List, Optional, Sequence, Tuple

from . import bitstream, compress, framing
from .codes import Err, Fmt, Huff, Level, Opcode, Status
from .config import Config
from .descriptor import Descriptor
from .gather import unpack_gather_list
from .inflate import inflate

ReadMem = Callable[[int, int], bytes]


class ModelUndefined(Exception):
    """The specification does not define the result of this job."""


@dataclass
class JobResult:
    status: Status
    err: Err = Err.NONE
    err_bit_offset: int = 0
    bytes_consumed: Optional[int] = 0
    bytes_produced: int = 0
    checksum: Optional[int] = 0
    output: bytes = b""
    tokens: Optional[list] = None  # compress: tokens of each segment
    drops: Optional[List[int]] = None  # compress: dropped positions of each segment

    def mismatches(self, cmpl) -> List[str]:
        """Differences between this prediction and a completion record (``Completion``).

        Fields the model does not predict (``None``) are not compared.
        """
        out = []
        for name in ("status", "err", "err_bit_offset", "bytes_consumed", "bytes_produced",
                     "checksum"):
            want = getattr(self, name)
            got = getattr(cmpl, name)
            if want is not None and int(want) != int(got):
                out.append(f"{name}: expected {int(want):#x}, got {int(got):#x}")
        return out


def read_source(desc: Descriptor, read_mem: ReadMem) -> bytes:
    """The job's source bytes, from one buffer or from its gather list.

    With a gather list, the source is the concatenation of the entries' buffers in list order,
    ``src_len`` bytes in all (formats page). A list whose lengths do not add up to ``src_len``,
    or an entry with address bits 63:48 or reserved bytes set, is not defined by the
    specification (``ModelUndefined``).
    """
    if not desc.flag_gather:
        return bytes(read_mem(desc.src_addr, desc.src_len)) if desc.src_len else b""
    if desc.src_len == 0:
        return b""
    entries = unpack_gather_list(read_mem(desc.src_addr, 16 * desc.gather_cnt), desc.gather_cnt)
    if sum(e.len for e in entries) != desc.src_len:
        raise ModelUndefined("gather list lengths do not add up to src_len")
    if any(e.addr >> 48 or e.rsvd for e in entries):
        raise ModelUndefined("gather entry with address bits 63:48 or reserved bytes set")
    return b"".join(bytes(read_mem(e.addr, e.len)) for e in entries if e.len)


def segment_plan(n: int) -> List[Tuple[int, int, int]]:
    """Segments of a compress job as (seg_start, seg_len, prime_len): one segment this release."""
    return [(0, n, 0)]


def compress_bytes(src: bytes, cfg: Config, fmt: int = Fmt.RAW, level: int = Level.FAST,
                   segments: Optional[Sequence[Tuple[int, int, int]]] = None):
    """(stream, tokens per segment, drops per segment) of a huff = fixed compress of ``src``."""
    src = bytes(src)
    if segments is None:
        segments = segment_plan(len(src))
    stream = bytearray(framing.header(fmt, cfg, level))
    toks, drops = [], []
    for k, (start, length, prime) in enumerate(segments):
        t, d = compress.tokenize(src, cfg, level, start, start + length, prime)
        toks.append(t)
        drops.append(d)
        stream += bitstream.encode_segment(t, cfg, last=k == len(segments) - 1)
    stream += framing.trailer(fmt, src)
    return bytes(stream), toks, drops


def expected_result(desc: Descriptor, read_mem: ReadMem, cfg: Config) -> JobResult:
    """Predicted completion of ``desc`` with host memory ``read_mem(addr, n) -> bytes``."""
    status, err = desc.validate(cfg)
    if status != Status.OK:
        return JobResult(status, err)
    if desc.opcode == Opcode.NOP:
        return JobResult(Status.OK)
    if desc.opcode == Opcode.COMPRESS:
        if desc.huff in (Huff.DYNAMIC, Huff.AUTO):
            return JobResult(Status.UNSUPPORTED, Err.UNSUP_HUFF)
        src = read_source(desc, read_mem)
        stream, toks, drops = compress_bytes(src, cfg, desc.fmt, desc.level)
        res = JobResult(Status.OK, Err.NONE, 0, len(src), len(stream),
                        framing.checksum(desc.fmt, src), stream, toks, drops)
        if len(stream) > desc.dst_cap:
            res.status = Status.OUTPUT_OVERFLOW
            res.err = Err.OUTPUT_FULL
            res.output = stream[:desc.dst_cap]
            res.bytes_produced = desc.dst_cap
        return res
    # Decompress: stateless jobs only in this release.
    if not (desc.flag_first and desc.flag_last):
        return JobResult(Status.UNSUPPORTED, Err.UNSUP_STATEFUL)
    src = read_source(desc, read_mem)
    r = inflate(src, desc.fmt, desc.dst_cap)
    return JobResult(r.status, r.err, r.err_bit_offset, r.bytes_consumed, r.bytes_produced,
                     r.checksum, r.output)
