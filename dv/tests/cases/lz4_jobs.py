"""LZ4 block decompress jobs for the top-level tests (dv/tests/top/tb_lz4_*.py).

Streams come from the ``lz4`` package (``lz4.block.compress(..., store_size=False)``, the raw
block format of "LZ4 Block Format Description", default and high-compression modes), or are
written byte by byte here for the error cases, where each case states the record the formats
page and the inflate lane page ("LZ4 decoder") define for it. The expected values of a valid
stream are the package's input and ``zlib.crc32`` of it; nothing is taken from the design.

The reference model does not predict LZ4 jobs yet (it rejects format 3 as ``BAD_FORMAT``), so
each job's expected record is set here, after the post and before the record can arrive, from
those independent values.
"""

import zlib
from dataclasses import dataclass
from typing import Optional

import lz4.block
from ampmodel.codes import Err, Status
from ampmodel.job import JobResult

FMT_LZ4 = 3  # format code (formats page, control word)
LEN_LIMIT = (1 << 24) - 1  # longest literal or match length (inflate lane page, LZ4 decoder)
HIST = 32768  # on-chip history of an inflate lane

# Error codes of LZ4 jobs (formats page, "Error codes"); Err may not list them yet.
ERR_LZ4_OFFSET_ZERO = 0x50
ERR_LZ4_OFFSET_FAR = 0x51
ERR_LZ4_TRUNCATED = 0x52
ERR_LZ4_END_RULE = 0x53
ERR_LZ4_LENGTH = 0x54
ERR_LZ4_OPTION = 0x0C


def compress(data: bytes, hc: bool = False, level: int = 9) -> bytes:
    """A raw LZ4 block of ``data`` from the lz4 package (no size prefix)."""
    if hc:
        return lz4.block.compress(data, mode="high_compression", compression=level,
                                  store_size=False)
    return lz4.block.compress(data, store_size=False)


def check_stream(stream: bytes, plain: bytes, name: str) -> None:
    """The package decompresses its own block to the input (a check of the stimulus)."""
    got = lz4.block.decompress(stream, uncompressed_size=max(len(plain), 1))
    assert got == plain, f"{name}: lz4 does not decompress its stream to the input"


def lit_len_bytes(n: int) -> bytes:
    """Length bytes after a nibble of 15 for a length of ``n`` (block format)."""
    assert n >= 15
    rest = n - 15
    return b"\xff" * (rest // 255) + bytes([rest % 255])


def sequence(lits: bytes, offset: Optional[int] = None, match: int = 4) -> bytes:
    """One sequence written by hand: token, literal-length bytes, literals, and (unless
    ``offset`` is None, the last sequence) the offset and match-length bytes."""
    ln = len(lits)
    lnib = min(ln, 15)
    mnib = 0 if offset is None else min(match - 4, 15)
    out = bytes([lnib << 4 | mnib])
    if ln >= 15:
        out += lit_len_bytes(ln)
    out += lits
    if offset is not None:
        out += offset.to_bytes(2, "little")
        if match - 4 >= 15:
            out += lit_len_bytes(match - 4)
    return out


@dataclass
class Lz4Expect:
    """The record a job must get: status, error, bit offset, counts and checksum (None: not
    compared), and the destination bytes (None: not defined)."""
    status: int
    err: int = 0
    off: int = 0
    consumed: Optional[int] = 0
    produced: Optional[int] = 0
    checksum: Optional[int] = 0
    output: Optional[bytes] = b""


def ok_expect(stream: bytes, plain: bytes) -> Lz4Expect:
    return Lz4Expect(Status.OK, Err.NONE, 0, len(stream), len(plain), zlib.crc32(plain), plain)


def error_expect(err: int, off: int, consumed: int, produced: Optional[int],
                 output: Optional[bytes] = None, status=Status.DATA_ERR) -> Lz4Expect:
    """A data error: the checksum is not compared (the record carries that of the bytes
    written, which the test compares only through the destination)."""
    return Lz4Expect(status, err, off, consumed, produced, None, output)


def lz4_job(jobs, qs, stream: bytes, exp: Lz4Expect, cap: Optional[int] = None, name="",
            src_offset=0, dst_offset=0, **fields):
    """A decompress job of format LZ4; the case keeps its expectation for set_expected()."""
    if cap is None:
        cap = max(exp.produced or 0, 1) + 64
    c = jobs.decompress(qs, stream, FMT_LZ4, cap=cap,
                        plain=exp.output if exp.status == Status.OK else None,
                        src_offset=src_offset, dst_offset=dst_offset, name=name, **fields)
    c.lz4_expect = exp
    return c


def set_expected(cases) -> None:
    """Replace the model's prediction (it does not decode LZ4) by the case's expectation; call
    right after the post, before any record can arrive."""
    for c in cases:
        x = getattr(c, "lz4_expect", None)
        if x is None:
            continue
        c.entry.expected = JobResult(x.status, x.err, x.off, x.consumed, x.produced, x.checksum,
                                     x.output)
