"""Deflate symbol tables (RFC 1951, sections 3.2.5 and 3.2.6): length and distance codes with
their extra bits, and the fixed Huffman code."""

from typing import Tuple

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
LITLEN_SYMS = 286  # literal/length symbols that occur
DIST_SYMS = 30  # distance symbols that occur
CL_SYMS = 19  # code-length alphabet
MAX_CODE_LEN = 15
MAX_CL_LEN = 7
# Order in which the code-length code lengths are sent (RFC 1951, section 3.2.7).
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
CL_EXTRA = (0,) * 16 + (2, 3, 7)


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
# Extra bits of every literal/length symbol 0..285 and distance symbol 0..29.
XL = [0] * 257 + list(LENGTH_EXTRA)
XD = list(DIST_EXTRA)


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


def reverse_bits(code: int, nbits: int) -> int:
    r = 0
    for _ in range(nbits):
        r = (r << 1) | (code & 1)
        code >>= 1
    return r


FIXED_LL_LEN = [fixed_litlen_code(s)[1] for s in range(288)]
# Fixed codes bit-reversed so they can be written least significant bit first.
FIXED_LITLEN = [(reverse_bits(*fixed_litlen_code(s)), fixed_litlen_code(s)[1]) for s in range(288)]
FIXED_DIST = [(reverse_bits(s, 5), 5) for s in range(32)]
