"""Deflate bit writer; fixed, dynamic and stored blocks and the segment end (compression
algorithm page, "Bit stream of a segment"; RFC 1951, sections 3.1.1, 3.2.4 to 3.2.7).

Bits are packed from the least significant bit of each byte; Huffman codes are sent from their
most significant bit, extra bits and header fields from their least significant bit.
"""

from typing import List, Optional, Sequence

from .blocks import BT_DYNAMIC, BT_FIXED, BlockPlan, SegmentBlock, cut_blocks, plan_segment
from .codes import STORED_MAX, Huff
from .compress import Token
from .config import Config
from .symbols import (  # noqa: F401  (re-exported for the inflate self-tests)
    DIST_BASE,
    DIST_CODE,
    DIST_EXTRA,
    END_OF_BLOCK,
    FIXED_DIST,
    FIXED_LITLEN,
    LENGTH_BASE,
    LENGTH_CODE,
    LENGTH_EXTRA,
    fixed_litlen_code,
    reverse_bits,
)

_reverse = reverse_bits


class BitWriter:
    """Packs bit fields from the least significant bit of each byte."""

    def __init__(self) -> None:
        self.out = bytearray()
        self.acc = 0
        self.nacc = 0

    def bits(self, value: int, nbits: int) -> None:
        """Write ``nbits`` of ``value``, least significant bit first."""
        if nbits == 0:
            return
        if value >> nbits:
            raise ValueError("value wider than its field")
        self.acc |= value << self.nacc
        self.nacc += nbits
        while self.nacc >= 8:
            self.out.append(self.acc & 0xFF)
            self.acc >>= 8
            self.nacc -= 8

    def huffman(self, code: int, nbits: int) -> None:
        """Write a Huffman code, most significant bit first."""
        self.bits(_reverse(code, nbits), nbits)

    def align(self) -> None:
        """Zero bits to the next byte boundary."""
        if self.nacc:
            self.bits(0, 8 - self.nacc)

    def raw_bytes(self, data: bytes) -> None:
        if self.nacc:
            raise ValueError("raw bytes off a byte boundary")
        self.out += data

    @property
    def bit_count(self) -> int:
        return 8 * len(self.out) + self.nacc

    def getvalue(self) -> bytes:
        if self.nacc:
            raise ValueError("stream not byte aligned")
        return bytes(self.out)


def write_fixed_tokens(bw: BitWriter, tokens: Sequence[Token]) -> None:
    for t in tokens:
        if t[0] == "L":
            bw.bits(*FIXED_LITLEN[t[1]])
        else:
            sym, ev, eb = LENGTH_CODE[t[1]]
            bw.bits(*FIXED_LITLEN[sym])
            bw.bits(ev, eb)
            dsym, dv, db = DIST_CODE[t[2]]
            bw.bits(*FIXED_DIST[dsym])
            bw.bits(dv, db)


def write_fixed_block(bw: BitWriter, tokens: Sequence[Token], final: bool = False) -> None:
    bw.bits(1 if final else 0, 1)  # BFINAL
    bw.bits(1, 2)  # BTYPE = 01, fixed Huffman
    write_fixed_tokens(bw, tokens)
    bw.bits(*FIXED_LITLEN[END_OF_BLOCK])


def write_segment_end(bw: BitWriter, last: bool) -> None:
    """Empty stored block (segment that is not the job's last) or final empty fixed block."""
    if last:
        write_fixed_block(bw, (), final=True)
        bw.align()
    else:
        bw.bits(0, 1)  # BFINAL = 0
        bw.bits(0, 2)  # BTYPE = 00, stored
        bw.align()
        bw.raw_bytes(b"\x00\x00\xff\xff")


def write_stored_block(bw: BitWriter, data: bytes) -> None:
    """Stored block (``BTYPE = 00``, BFINAL = 0): alignment, LEN, NLEN and the bytes."""
    n = len(data)
    if n > STORED_MAX:
        raise ValueError("stored block over 65535 bytes")
    bw.bits(0, 1)
    bw.bits(0, 2)
    bw.align()
    bw.bits(n, 16)
    bw.bits(n ^ 0xFFFF, 16)
    bw.raw_bytes(data)


def write_dynamic_block(bw: BitWriter, tokens: Sequence[Token], plan: BlockPlan) -> None:
    """Dynamic block (``BTYPE = 10``, BFINAL = 0): the header the plan describes, the tokens in
    its codes with their extra bits, end-of-block."""
    bw.bits(0, 1)
    bw.bits(2, 2)
    bw.bits(plan.hdr_bits, plan.hdr_nbits)
    ll = [(reverse_bits(c, n), n) for c, n in zip(plan.code_ll, plan.len_ll)]
    dd = [(reverse_bits(c, n), n) for c, n in zip(plan.code_d, plan.len_d)]
    put = bw.bits
    for t in tokens:
        if t[0] == "L":
            c, n = ll[t[1]]
            if not n:
                raise AssertionError("literal without a code")
            put(c, n)
        else:
            sym, ev, eb = LENGTH_CODE[t[1]]
            c, n = ll[sym]
            dsym, dv, db = DIST_CODE[t[2]]
            c2, n2 = dd[dsym]
            if not n or not n2:
                raise AssertionError("match without a code")
            put(c | (ev << n), n + eb)
            put(c2 | (dv << n2), n2 + db)
    put(*ll[END_OF_BLOCK])


def encode_segment(tokens: Sequence[Token], cfg: Config, last: bool = True,
                   huff: int = Huff.FIXED, data: Optional[bytes] = None,
                   blocks: Optional[List[SegmentBlock]] = None) -> bytes:
    """Bit stream of one segment: its blocks in the types ``huff`` gives, then the segment end.

    ``data`` is the segment's own source bytes (needed for stored blocks under huff = auto);
    ``blocks`` the segment's planned blocks (``blocks.plan_segment``), made here when absent.
    """
    bw = BitWriter()
    if blocks is None:
        blocks = plan_segment(tokens, cfg.tokbuf_depth, huff)
    for b in blocks:
        start = bw.bit_count
        if b.btype == BT_FIXED:
            write_fixed_block(bw, b.tokens)
        elif b.btype == BT_DYNAMIC:
            write_dynamic_block(bw, b.tokens, b.plan)
        else:
            if data is None:
                raise ValueError("a stored block needs the segment's source bytes")
            nbytes = b.plan.src_bytes
            chunk = bytes(data[b.src_offset:b.src_offset + nbytes])
            if len(chunk) != nbytes:
                raise ValueError("segment source shorter than its tokens")
            write_stored_block(bw, chunk)
        if b.plan is not None:
            if b.plan.pos != start % 8 or bw.bit_count - start != b.plan.cost:
                raise AssertionError("block cost or position differs from the written bits")
    write_segment_end(bw, last)
    return bw.getvalue()
def block_sizes(tokens: Sequence[Token], cfg: Config) -> List[int]:
    """Token count of every block of a segment (for token-buffer checks)."""
    return [len(b) for b in cut_blocks(tokens, cfg.tokbuf_depth)]
