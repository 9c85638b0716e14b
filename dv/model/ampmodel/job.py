"""Expected completion of one job: ``expected_result(desc, read_mem, cfg)``.

The model predicts the result of a job that meets no AXI error and is not aborted. Fields the
specification leaves open are ``None`` (not predicted); see the compress and inflate modules.
``abort_mismatches`` is the queue-level rule for a job of a queue that is aborted while the job
may be in flight: its record is either the predicted one or an ABORTED one.
"""

from dataclasses import dataclass, field
from typing import Callable, List, Optional, Sequence, Tuple

from . import bitstream, blocks, compress, framing
from . import segments as segsplit
from .codes import FMT_CODE_LZ4, Err, Fmt, Huff, Level, Opcode, Status
from .completion import is_aborted
from .compress_best import BestLengths
from .config import Config
from .descriptor import FORMATS_BUILT, Descriptor
from .gather import unpack_gather_list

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
    output: Optional[bytes] = b""  # None: the destination's content is not defined
    tokens: Optional[list] = None  # compress: tokens of each segment
    drops: Optional[List[int]] = None  # compress: dropped positions of each segment
    # compress: segments, blocks and per-segment streams (job.CompressDetail)
    detail: Optional["CompressDetail"] = None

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

    def abort_mismatches(self, cmpl) -> List[str]:
        """Differences from the rule for a job of an aborted queue (register map, "Abort": every
        record written is either the job's normal record or an ABORTED one): an ABORTED record
        (status and error code ABORTED; byte counts and checksum undefined) matches; any other
        record must be this prediction. ``err_bit_offset`` is 0 in an ABORTED record (formats
        page: it is set for decompress data errors only)."""
        if is_aborted(cmpl):
            if int(cmpl.err_bit_offset):
                return [f"err_bit_offset: expected 0 in an ABORTED record, got "
                        f"{int(cmpl.err_bit_offset):#x}"]
            return []
        return self.mismatches(cmpl)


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


def read_dictionary(desc: Descriptor, read_mem: ReadMem) -> Optional[bytes]:
    """The preset dictionary D of a job with ``flag_dict`` (``dict_len`` bytes at
    ``dict_addr``), else None."""
    if not desc.flag_dict:
        return None
    return bytes(read_mem(desc.dict_addr, desc.dict_len))


def dict_primes(segments: Sequence[Tuple[int, int, int]],
                dict_len: int) -> List[Tuple[int, int, int]]:
    """Segments with the primes of a job with a preset dictionary of ``dict_len`` bytes
    (formats page, "Preset dictionaries"): segment 0 is primed with all of D, whatever the
    descriptor's prime; a later segment at ``s`` with the last ``min(prime, s + dict_len)``
    bytes of D followed by the source bytes before ``s`` (``prime`` is the segment's prime of
    the split, already clamped to the window). The prime length counts bytes of D and of the
    source together."""
    out = []
    for k, (start, length, prime) in enumerate(segments):
        out.append((start, length, dict_len if k == 0 else min(prime, start + dict_len)))
    return out


def segment_plan(n: int, cfg: Optional[Config] = None, lanes: int = 1,
                 prime: int = 0) -> List[Tuple[int, int, int]]:
    """Segments of a compress job as (seg_start, seg_len, prime_len) ("Segment split"); without
    ``cfg`` the job runs whole."""
    if cfg is None:
        return [(0, n, 0)]
    return [tuple(s) for s in segsplit.segment_plan(n, lanes, prime, cfg)]


@dataclass
class CompressDetail:
    """Everything the model decides for one compress job, per segment in segment order."""

    stream: bytes
    segments: List[Tuple[int, int, int]]  # (seg_start, seg_len, prime_len)
    tokens: List[list]
    drops: List[int]
    blocks: List[list]  # blocks.SegmentBlock of each segment
    seg_streams: List[bytes]  # each segment's bits (no zlib/gzip header or trailer)
    seg_checksums: List[int]  # per-segment checksum of the job's format
    checksum: int  # combined in segment order
    chain_depths: List[int] = field(default_factory=list)  # level best: CHAIN_DEPTH per segment


def compress_detail(src: bytes, cfg: Config, fmt: int = Fmt.RAW, level: int = Level.FAST,
                    huff: int = Huff.FIXED,
                    segments: Optional[Sequence[Tuple[int, int, int]]] = None,
                    best: Optional[BestLengths] = None,
                    dictionary: Optional[bytes] = None) -> CompressDetail:
    """The compressed stream of ``src`` and its per-segment detail; ``best``: the BEST_NICE
    and BEST_GOOD lengths of a level-best job (reset values when None).

    ``dictionary``: the job's preset dictionary D, or None. With D, each segment's
    ``prime_len`` is the length of its whole prime, D's bytes included (``dict_primes`` gives
    them from the split); the lane sees the bytes of ``D + src`` from ``dict_len + seg_start -
    prime_len`` to ``dict_len + seg_end``; the zlib header carries FDICT and DICTID. D is not in
    the checksum or the trailer. ``segments`` then holds these primes.
    """
    src = bytes(src)
    if segments is None:
        segments = segment_plan(len(src))
    segments = [tuple(s) for s in segments]
    dl = 0 if dictionary is None else len(dictionary)
    lane_src = src if dictionary is None else bytes(dictionary) + src
    stream = bytearray(framing.header(fmt, cfg, level, dictionary))
    toks, drops, blks, seg_streams, cks, depths = [], [], [], [], [], []
    for k, (start, length, prime) in enumerate(segments):
        tr = compress.SegmentTrace()
        t, d = compress.tokenize(lane_src, cfg, level, dl + start, dl + start + length, prime,
                                 tr, best)
        depths.append(tr.chain_depth)
        own = src[start:start + length]
        b = blocks.plan_segment(t, cfg.tokbuf_depth, huff)
        seg = bitstream.encode_segment(t, cfg, last=k == len(segments) - 1, huff=huff,
                                       data=own, blocks=b)
        toks.append(t)
        drops.append(d)
        blks.append(b)
        seg_streams.append(seg)
        cks.append(framing.checksum(fmt, own))
        stream += seg
    combined = framing.combine(fmt, cks, [s[1] for s in segments])
    if combined != framing.checksum(fmt, src):
        raise AssertionError("combined checksum differs from the checksum of the source")
    stream += framing.trailer(fmt, src)
    return CompressDetail(bytes(stream), segments, toks, drops, blks, seg_streams, cks, combined,
                          depths)


def compress_bytes(src: bytes, cfg: Config, fmt: int = Fmt.RAW, level: int = Level.FAST,
                   segments: Optional[Sequence[Tuple[int, int, int]]] = None,
                   huff: int = Huff.FIXED, best: Optional[BestLengths] = None,
                   dictionary: Optional[bytes] = None):
    """(stream, tokens per segment, drops per segment) of a compress of ``src``; with a
    ``dictionary`` and no ``segments`` the job runs whole, primed with all of D."""
    if dictionary is not None and segments is None:
        segments = dict_primes(segment_plan(len(src)), len(dictionary))
    d = compress_detail(src, cfg, fmt, level, huff, segments, best, dictionary)
    return d.stream, d.tokens, d.drops


def expected_result(desc: Descriptor, read_mem: ReadMem, cfg: Config,
                    streams=None, best: Optional[BestLengths] = None,
                    formats=FORMATS_BUILT, history: Optional[int] = None) -> JobResult:
    """Predicted completion of ``desc`` with host memory ``read_mem(addr, n) -> bytes``.

    ``streams`` (``decompress.ContextStore``) carries the context records of stateful
    decompress streams from one prediction to the next. ``best``: the BEST_NICE and BEST_GOOD
    register values a level-best job runs with (their reset values when None).

    ``formats``: the build's (opcode, format code) pairs of validation check 4, this release's
    by default (``descriptor.FORMATS_BUILT``: LZ4 decompress, no LZ4 compress, no Zstandard).
    An LZ4 job (format code 3) that passes validation is predicted by the LZ4 model
    (``lz4.expected_lz4``: decompress by its block decoder, with ``history`` the largest offset
    the inflate lane serves; None: the on-chip 32 KiB of this release, as far history is not
    built and a longer offset that stays inside the output is ``UNSUPPORTED`` /
    ``LZ4_OFFSET_FAR``, formats page, "LZ4 and Zstandard jobs").
    """
    status, err = desc.validate(cfg, formats)
    if status != Status.OK:
        return JobResult(status, err)
    if desc.opcode == Opcode.NOP:
        return JobResult(Status.OK)
    if desc.format_code == FMT_CODE_LZ4:
        from . import lz4  # lz4 builds on this module's JobResult
        reach = lz4.HISTORY_NEAR if history is None else history
        return lz4.expected_lz4(desc, read_source(desc, read_mem), cfg, best, formats, reach)
    if desc.opcode == Opcode.COMPRESS:
        src = read_source(desc, read_mem)
        dictionary = read_dictionary(desc, read_mem)
        segs = segment_plan(len(src), cfg, desc.lanes, desc.prime)
        if dictionary is not None:
            segs = dict_primes(segs, len(dictionary))
        d = compress_detail(src, cfg, desc.fmt, desc.level, desc.huff, segs, best, dictionary)
        stream = d.stream
        res = JobResult(Status.OK, Err.NONE, 0, len(src), len(stream), d.checksum, stream,
                        d.tokens, d.drops, d)
        if len(stream) > desc.dst_cap:
            res.status = Status.OUTPUT_OVERFLOW
            res.err = Err.OUTPUT_FULL
            res.bytes_produced = desc.dst_cap
            # The job may stop before it has read all of S: its checksum is not defined.
            res.checksum = None
            # One segment: exactly the first dst_cap bytes of the stream; a split job's bytes
            # below dst + dst_cap are not defined.
            res.output = stream[:desc.dst_cap] if len(segs) == 1 else None
        return res
    # Decompress: stateless, or stateful through the context record at ctx_addr.
    from .decompress import expected_decompress
    return expected_decompress(desc, read_source(desc, read_mem), read_mem, streams,
                               read_dictionary(desc, read_mem))
