"""Expected completion of a decompress job, stateless or stateful (decompression semantics page;
context record on the formats page).

``expected_decompress(desc, src, read_mem, streams)`` predicts the job from its source bytes and,
for a job without ``flag_first``, from the context record at ``ctx_addr``. The record comes from
``streams`` (a ``ContextStore``: the records the model predicted for earlier jobs, in the order the
jobs were predicted) or, for an address the store does not hold, from host memory as
``read_mem`` gives it at prediction time. A job without ``flag_last`` that completes with ``OK``
stores the record it saves; the result carries it as ``ctx_record`` (the bytes the lane writes
at ``ctx_addr``: the 0x200-byte header and the history).
"""

from dataclasses import dataclass
from typing import Callable, Dict, Optional

from . import inflate_ctx
from .codes import Status
from .inflate_stream import inflate_job
from .job import JobResult, ModelUndefined

ReadMem = Callable[[int, int], bytes]


@dataclass
class DecompressResult(JobResult):
    ctx_record: Optional[bytes] = None  # record saved at ctx_addr (None: nothing saved)
    ctx_restored: bool = False  # the job reads the record at ctx_addr


class ContextStore:
    """Context records the model expects at each ``ctx_addr``, in prediction order."""

    UNKNOWN = object()

    def __init__(self) -> None:
        self.records: Dict[int, object] = {}

    def get(self, addr: int, read_mem: ReadMem) -> bytes:
        rec = self.records.get(addr)
        if rec is self.UNKNOWN:
            raise ModelUndefined(f"context record at {addr:#x} follows a job the model does "
                                 "not predict")
        if rec is not None:
            return rec
        return read_record(addr, read_mem)

    def put(self, addr: int, rec: bytes) -> None:
        self.records[addr] = rec

    def forget(self, addr: int) -> None:
        """The record at ``addr`` is not predictable (a job of its stream met an AXI error)."""
        self.records[addr] = self.UNKNOWN


def read_record(addr: int, read_mem: ReadMem) -> bytes:
    """The record in memory: its header, then as many history bytes as its out_total (and the
    preset dictionary length it keeps, ``inflate_ctx``) names (at most 32768)."""
    hdr = bytes(read_mem(addr, inflate_ctx.HEADER_BYTES))
    out_total = int.from_bytes(hdr[0x10:0x18], "little") & inflate_ctx.TOTAL_MASK
    off = inflate_ctx.DICT_LEN_OFFSET
    dict_len = int.from_bytes(hdr[off:off + 2], "little")
    h = min(out_total + dict_len, inflate_ctx.HISTORY)
    return hdr + (bytes(read_mem(addr + inflate_ctx.HEADER_BYTES, h)) if h else b"")


def expected_decompress(desc, src: bytes, read_mem: ReadMem,
                        streams: Optional[ContextStore] = None,
                        dictionary: Optional[bytes] = None) -> DecompressResult:
    """``dictionary``: the preset dictionary D of a job with ``flag_dict`` (read at
    ``dict_addr``), else None."""
    record = None
    first = bool(desc.flag_first)
    last = bool(desc.flag_last)
    if not first:
        record = (streams.get(desc.ctx_addr, read_mem) if streams is not None
                  else read_record(desc.ctx_addr, read_mem))
    r, saved = inflate_job(src, desc.fmt, desc.dst_cap, first=first, last=last, record=record,
                           dictionary=dictionary)
    res = DecompressResult(r.status, r.err, r.err_bit_offset, r.bytes_consumed,
                           r.bytes_produced, r.checksum, r.output, ctx_record=saved,
                           ctx_restored=not first)
    if saved is not None and streams is not None:
        streams.put(desc.ctx_addr, saved)
    if saved is not None and r.status != Status.OK:
        raise AssertionError("a record saved by a job that did not complete with OK")
    return res
