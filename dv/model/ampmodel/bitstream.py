"""Deflate bit writer and fixed-Huffman coding (RFC 1951, sections 3.1.1, 3.2.5 and 3.2.6).

Bits are packed from the least significant bit of each byte; Huffman codes are sent from their
most significant bit, extra bits and header fields from their least significant bit.
"""

from typing import List, Sequence, Tuple

from .blocks import cut_blocks
from .compress import Token
from .config import Config

# Length codes 257..285: (base length, extra bits) (RFC 1951, section 3.2.5).
LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83,
               99, 115, 131, 163, 195, 227, 258)
LENGTH_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5,
                5, 0)
# Distance codes 0..29: (base distance, extra bits).
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025,
             1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
              12, 12, 13, 13)

END_OF_BLOCK = 256


def _length_code(length: int) -> Tuple[int, int, int]:
    """(symbol, extra value, extra bits) of a match length 3..258."""
    if not 3 <= length <= 258:
        raise ValueError(f"length {length}")
    if length == 258:
        return 285, 0, 0
    for i in range(len(LENGTH_BASE) - 2, -1, -1):
        if LENGTH_BASE[i] <= length:
            return 257 + i, length - LENGTH_BASE[i], LENGTH_EXTRA[i]
    raise AssertionError


def _dist_code(dist: int) -> Tuple[int, int, int]:
    """(symbol, extra value, extra bits) of a distance 1..32768."""
    if not 1 <= dist <= 32768:
        raise ValueError(f"distance {dist}")
    for i in range(len(DIST_BASE) - 1, -1, -1):
        if DIST_BASE[i] <= dist:
            return i, dist - DIST_BASE[i], DIST_EXTRA[i]
    raise AssertionError


LENGTH_CODE = [None] * 3 + [_length_code(n) for n in range(3, 259)]
DIST_CODE = [None] + [_dist_code(d) for d in range(1, 32769)]


def fixed_litlen_code(sym: int) -> Tuple[int, int]:
    """(code, bit count) of a literal/length symbol in the fixed code (section 3.2.6)."""
    if sym < 144:
        return 0x30 + sym, 8
    if sym < 256:
        return 0x190 + sym - 144, 9
    if sym < 280:
        return sym - 256, 7
    if sym < 288:
        return 0xC0 + sym - 280, 8
    raise ValueError(sym)


def _reverse(code: int, nbits: int) -> int:
    r = 0
    for _ in range(nbits):
        r = (r << 1) | (code & 1)
        code >>= 1
    return r


# Fixed codes bit-reversed so they can be written least significant bit first.
FIXED_LITLEN = [(_reverse(*fixed_litlen_code(s)), fixed_litlen_code(s)[1]) for s in range(288)]
FIXED_DIST = [(_reverse(s, 5), 5) for s in range(32)]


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


def encode_segment(tokens: Sequence[Token], cfg: Config, last: bool = True) -> bytes:
    """Bit stream of one segment with huff = fixed: its blocks, then the segment end."""
    bw = BitWriter()
    for blk in cut_blocks(tokens, cfg.tokbuf_depth):
        write_fixed_block(bw, blk)
    write_segment_end(bw, last)
    return bw.getvalue()


def block_sizes(tokens: Sequence[Token], cfg: Config) -> List[int]:
    """Token count of every block of a segment (for token-buffer checks)."""
    return [len(b) for b in cut_blocks(tokens, cfg.tokbuf_depth)]
