"""Block structure of a Deflate stream (RFC 1951), read independently of the reference model.

``deflate_blocks(data, fmt)`` walks a raw, zlib or gzip stream block by block and returns one
``DeflateBlock`` per block: BFINAL, BTYPE, the bit offsets of its header and of its end in the
Deflate part, and for a dynamic block HLIT, HDIST, HCLEN and the literal/length and distance code
lengths it transmits. It decodes every symbol to find where a block ends (a Huffman block ends at
its end-of-block code, a stored block after LEN bytes), so it doubles as an inflater; the tests use
Python's zlib for the output and this walker only for the block types and code lengths that zlib
does not report. A malformed stream raises ``DeflateError``.
"""

from dataclasses import dataclass, field
from typing import List, Optional

CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
LEN_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83, 99,
            115, 131, 163, 195, 227, 258)
LEN_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
             1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12,
              12, 13, 13)
BTYPE_STORED = 0
BTYPE_FIXED = 1
BTYPE_DYNAMIC = 2


class DeflateError(Exception):
    """The stream is not valid Deflate."""


@dataclass
class DeflateBlock:
    bfinal: int
    btype: int
    bit_start: int  # bit offset of BFINAL within the Deflate part
    bit_end: int = 0  # bit offset after the block's last bit
    src_bytes: int = 0  # bytes the block produces
    hlit: int = 0
    hdist: int = 0
    hclen: int = 0
    len_ll: List[int] = field(default_factory=list)
    len_d: List[int] = field(default_factory=list)
    matches: int = 0
    dist_codes: List[int] = field(default_factory=list)  # distance code of every match


class _Bits:
    def __init__(self, data: bytes, start_byte: int):
        self.data = data
        self.pos = 8 * start_byte
        self.start = self.pos

    def bits(self, n: int) -> int:
        v = 0
        for k in range(n):
            byte = self.pos >> 3
            if byte >= len(self.data):
                raise DeflateError("stream ends inside a block")
            v |= ((self.data[byte] >> (self.pos & 7)) & 1) << k
            self.pos += 1
        return v

    def align(self) -> None:
        self.pos = (self.pos + 7) & ~7

    @property
    def rel(self) -> int:
        return self.pos - self.start


class _Decoder:
    """Canonical Huffman decoder of one code (RFC 1951, section 3.2.2)."""

    def __init__(self, lengths: List[int], what: str):
        self.what = what
        self.table = {}
        max_len = max(lengths) if lengths else 0
        bl_count = [0] * (max_len + 2)
        for n in lengths:
            if n:
                bl_count[n] += 1
        code = 0
        next_code = [0] * (max_len + 2)
        for bits in range(1, max_len + 1):
            code = (code + bl_count[bits - 1]) << 1
            next_code[bits] = code
        left = 1
        for bits in range(1, max_len + 1):
            left = (left << 1) - bl_count[bits]
            if left < 0:
                raise DeflateError(f"{what}: oversubscribed code")
        for sym, n in enumerate(lengths):
            if n:
                self.table[(n, next_code[n])] = sym
                next_code[n] += 1
        self.max_len = max_len

    def decode(self, br: _Bits) -> int:
        code = 0
        for n in range(1, self.max_len + 1):
            code = (code << 1) | br.bits(1)
            sym = self.table.get((n, code))
            if sym is not None:
                return sym
        raise DeflateError(f"{self.what}: no symbol for the next bits")


def _fixed_lengths():
    ll = [8] * 144 + [9] * 112 + [7] * 24 + [8] * 8
    return ll, [5] * 30


def _header_bytes(data: bytes, fmt: int) -> int:
    """Bytes before the Deflate part: 0 raw, 2 zlib, 10 gzip (this block writes no optional
    gzip fields; a stream with them is rejected)."""
    if fmt == 0:
        return 0
    if fmt == 1:
        if len(data) < 2 or (data[0] * 256 + data[1]) % 31 or data[0] & 0x0F != 8:
            raise DeflateError("bad zlib header")
        if data[1] & 0x20:
            raise DeflateError("zlib preset dictionary")
        return 2
    if len(data) < 10 or data[0:3] != b"\x1f\x8b\x08":
        raise DeflateError("bad gzip header")
    if data[3]:
        raise DeflateError("gzip optional fields present")
    return 10


def deflate_blocks(data: bytes, fmt: int = 0, limit: Optional[int] = None) -> List[DeflateBlock]:
    """Blocks of the stream up to and including the first block with BFINAL set.

    ``fmt``: 0 raw, 1 zlib, 2 gzip. ``limit`` stops after that many blocks.
    """
    br = _Bits(bytes(data), _header_bytes(data, fmt))
    out: List[DeflateBlock] = []
    while True:
        blk = DeflateBlock(bfinal=0, btype=0, bit_start=br.rel)
        blk.bfinal = br.bits(1)
        blk.btype = br.bits(2)
        if blk.btype == BTYPE_STORED:
            br.align()
            n = br.bits(16)
            nn = br.bits(16)
            if n != (~nn & 0xFFFF):
                raise DeflateError(f"stored block at bit {blk.bit_start}: LEN {n:#x} NLEN {nn:#x}")
            br.pos += 8 * n
            if br.pos > 8 * len(br.data):
                raise DeflateError("stream ends inside a stored block")
            blk.src_bytes = n
        elif blk.btype in (BTYPE_FIXED, BTYPE_DYNAMIC):
            if blk.btype == BTYPE_FIXED:
                len_ll, len_d = _fixed_lengths()
            else:
                blk.hlit = br.bits(5) + 257
                blk.hdist = br.bits(5) + 1
                blk.hclen = br.bits(4) + 4
                len_cl = [0] * 19
                for k in range(blk.hclen):
                    len_cl[CL_ORDER[k]] = br.bits(3)
                cl = _Decoder(len_cl, "code-length code")
                seq: List[int] = []
                while len(seq) < blk.hlit + blk.hdist:
                    sym = cl.decode(br)
                    if sym < 16:
                        seq.append(sym)
                    elif sym == 16:
                        if not seq:
                            raise DeflateError("repeat code 16 with no previous length")
                        seq += [seq[-1]] * (3 + br.bits(2))
                    elif sym == 17:
                        seq += [0] * (3 + br.bits(3))
                    else:
                        seq += [0] * (11 + br.bits(7))
                if len(seq) != blk.hlit + blk.hdist:
                    raise DeflateError("code lengths run past HLIT + HDIST")
                len_ll = seq[:blk.hlit] + [0] * (288 - blk.hlit)
                len_d = seq[blk.hlit:] + [0] * (32 - blk.hdist)
                blk.len_ll = seq[:blk.hlit]
                blk.len_d = seq[blk.hlit:]
                if len_ll[256] == 0:
                    raise DeflateError("dynamic block without an end-of-block code")
            dll = _Decoder(len_ll, "literal/length code")
            dd = _Decoder(len_d, "distance code")
            while True:
                sym = dll.decode(br)
                if sym < 256:
                    blk.src_bytes += 1
                elif sym == 256:
                    break
                elif sym <= 285:
                    k = sym - 257
                    blk.src_bytes += LEN_BASE[k] + br.bits(LEN_EXTRA[k])
                    dsym = dd.decode(br)
                    if dsym > 29:
                        raise DeflateError(f"distance symbol {dsym}")
                    br.bits(DIST_EXTRA[dsym])
                    blk.matches += 1
                    blk.dist_codes.append(dsym)
                else:
                    raise DeflateError(f"literal/length symbol {sym}")
        else:
            raise DeflateError(f"BTYPE 11 at bit {blk.bit_start}")
        blk.bit_end = br.rel
        out.append(blk)
        if blk.bfinal or (limit is not None and len(out) >= limit):
            return out
