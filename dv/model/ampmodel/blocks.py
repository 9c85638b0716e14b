"""Blocks of a segment (compression algorithm page, "Blocks" to "Block bit costs").

``cut_blocks``: a block takes tokens in order and closes before a token that would make it hold
more than ``TB`` tokens, cover more than 65535 source bytes or lie in another taper zone (zones
counted back from the segment's end: ``taper_zone``). A segment of zero bytes has no block.

``plan_block``: for one block's histograms (``f_ll`` with the end-of-block count, ``f_d``), its
source byte count, the Huffman mode and the bit position ``pos`` of its header, everything the
table builder decides: code lengths and canonical codes of the literal/length, distance and
code-length alphabets, HLIT, HDIST, HCLEN, the run-length coded code lengths, the header bits
after BTYPE, the exact stored, fixed and dynamic bit costs and the block type.
"""

from dataclasses import dataclass, field
from typing import List, Optional, Sequence, Tuple

from .codes import STORED_MAX, Huff
from .compress import Token, token_bytes
from .huffman import canonical_codes, code_lengths
from .symbols import (
    CL_EXTRA,
    CL_ORDER,
    CL_SYMS,
    DIST_CODE,
    DIST_SYMS,
    END_OF_BLOCK,
    FIXED_LL_LEN,
    LENGTH_CODE,
    LITLEN_SYMS,
    MAX_CL_LEN,
    MAX_CODE_LEN,
    XD,
    XL,
    reverse_bits,
)

# Block types (amp_pkg::btype_e, BTYPE of RFC 1951, section 3.2.3).
BT_STORED = 0
BT_FIXED = 1
BT_DYNAMIC = 2
BTYPE_NAMES = {BT_STORED: "stored", BT_FIXED: "fixed", BT_DYNAMIC: "dynamic"}


# Taper zones (compression page, "Blocks"): counted back from the segment's last byte, the
# last 8 KiB, the 16 KiB and the 24 KiB before it, then zones of 32 KiB back to the start.
TAPER_Z0 = 8192
TAPER_Z1 = 24576
TAPER_Z2 = 49152
TAPER_SHIFT = 15


def taper_zone(u: int) -> int:
    """Zone of a token whose first byte lies ``u`` bytes before the segment's last byte."""
    if u < TAPER_Z0:
        return 0
    if u < TAPER_Z1:
        return 1
    if u < TAPER_Z2:
        return 2
    return 3 + ((u - TAPER_Z2) >> TAPER_SHIFT)


def taper_bounds(seg_len: int) -> List[int]:
    """Lengths of a segment's taper zones in stream order (first zone first)."""
    if seg_len <= 0:
        return []
    out = []
    u = seg_len - 1
    while u >= 0:
        z = taper_zone(u)
        lo = u  # lowest distance of zone z
        if z == 0:
            lo = 0
        elif z == 1:
            lo = TAPER_Z0
        elif z == 2:
            lo = TAPER_Z1
        else:
            lo = TAPER_Z2 + ((z - 3) << TAPER_SHIFT)
        out.append(u - lo + 1)
        u = lo - 1
    return out


def cut_blocks(tokens: Sequence[Token], tb: int, seg_len: Optional[int] = None,
               bounds: Optional[Sequence[int]] = None) -> List[List[Token]]:
    """Blocks of a segment's tokens: a block closes before a token that would make it hold
    more than ``tb`` tokens or cover more than 65535 source bytes, or whose taper zone differs
    from the block's. ``seg_len`` (the segment command's length) defaults to the bytes the
    tokens cover; ``bounds`` (zone lengths in stream order) replaces the taper zones for the
    timing model's ratings of other zone sets."""
    if seg_len is None:
        seg_len = sum(token_bytes(t) for t in tokens)
    if bounds is None:
        bounds = taper_bounds(seg_len)
    ends = []
    acc = 0
    for b in bounds:
        acc += b
        ends.append(acc)
    blocks: List[List[Token]] = []
    cur: List[Token] = []
    covered = 0
    start = 0
    zone = 0
    for t in tokens:
        n = token_bytes(t)
        z = zone
        while z < len(ends) - 1 and start >= ends[z]:
            z += 1
        if cur and (len(cur) + 1 > tb or covered + n > STORED_MAX or z != zone):
            blocks.append(cur)
            cur = []
            covered = 0
        zone = z
        cur.append(t)
        covered += n
        start += n
    if cur:
        blocks.append(cur)
    return blocks


def histograms(tokens: Sequence[Token]) -> Tuple[List[int], List[int], int]:
    """``(f_ll, f_d, source bytes)`` of a block: ``f_ll[256] = 1`` for its end-of-block."""
    f_ll = [0] * LITLEN_SYMS
    f_d = [0] * DIST_SYMS
    nbytes = 0
    for t in tokens:
        if t[0] == "L":
            f_ll[t[1]] += 1
            nbytes += 1
        else:
            f_ll[LENGTH_CODE[t[1]][0]] += 1
            f_d[DIST_CODE[t[2]][0]] += 1
            nbytes += t[1]
    f_ll[END_OF_BLOCK] += 1
    return f_ll, f_d, nbytes


def run_length_code(seq: Sequence[int]) -> List[Tuple[int, int, int]]:
    """The code-length sequence run-length coded into ``(symbol, extra value, extra bits)``."""
    out = []
    i = 0
    n = len(seq)
    while i < n:
        v = seq[i]
        r = 1
        while i + r < n and seq[i + r] == v:
            r += 1
        if v == 0:
            if r >= 11:
                rr = min(r, 138)
                out.append((18, rr - 11, 7))
                i += rr
            elif r >= 3:
                out.append((17, r - 3, 3))
                i += r
            else:
                out.append((0, 0, 0))
                i += 1
        else:
            out.append((v, 0, 0))
            i += 1
            r -= 1
            while r >= 3:
                rr = min(r, 6)
                out.append((16, rr - 3, 2))
                i += rr
                r -= rr
    return out


def hclen_of(len_cl: Sequence[int]) -> int:
    """Smallest count >= 4 of the permuted order that holds every used code-length symbol."""
    last = max((k for k, s in enumerate(CL_ORDER) if len_cl[s] > 0), default=-1)
    return max(4, last + 1)


def stored_cost(pos: int, nbytes: int) -> int:
    return 3 + ((8 - ((pos + 3) % 8)) % 8) + 32 + 8 * nbytes


def fixed_cost(f_ll: Sequence[int], f_d: Sequence[int]) -> int:
    return (3 + sum(f * (FIXED_LL_LEN[s] + XL[s]) for s, f in enumerate(f_ll) if f)
            + sum(f * (5 + XD[s]) for s, f in enumerate(f_d) if f))


@dataclass
class BlockPlan:
    """The table builder's result for one block (fields named as on the specification page)."""

    f_ll: List[int]
    f_d: List[int]
    src_bytes: int
    huff: int
    pos: int
    len_ll: List[int] = field(default_factory=list)
    len_d: List[int] = field(default_factory=list)
    code_ll: List[int] = field(default_factory=list)
    code_d: List[int] = field(default_factory=list)
    hlit: int = 0
    hdist: int = 0
    rle: List[Tuple[int, int, int]] = field(default_factory=list)
    f_cl: List[int] = field(default_factory=list)
    len_cl: List[int] = field(default_factory=list)
    code_cl: List[int] = field(default_factory=list)
    hclen: int = 0
    hdr_bits: int = 0  # header after BTYPE, first stream bit in bit 0
    hdr_nbits: int = 0
    cost_dynamic: int = 0
    cost_fixed: int = 0
    cost_stored: int = 0
    btype: int = BT_DYNAMIC

    @property
    def cost(self) -> int:
        """Bit cost of the chosen type."""
        return {BT_STORED: self.cost_stored, BT_FIXED: self.cost_fixed,
                BT_DYNAMIC: self.cost_dynamic}[self.btype]

    @property
    def next_pos(self) -> int:
        """``pos`` of the next block of the segment."""
        return (self.pos + self.cost) % 8

    @property
    def table(self) -> List[Tuple[int, int]]:
        """The 316 ``(code, length)`` entries of a dynamic block's table, in the order of the
        builder's tbl beats: literal/length symbols 0..285, then distance symbols 0..29."""
        return list(zip(self.code_ll, self.len_ll)) + list(zip(self.code_d, self.len_d))

    def hdr_bit_list(self) -> List[int]:
        return [(self.hdr_bits >> k) & 1 for k in range(self.hdr_nbits)]


def plan_block(f_ll: Sequence[int], f_d: Sequence[int], src_bytes: int, huff: int,
               pos: int = 0) -> BlockPlan:
    """Codes, header, costs and block type of a block with the given histograms.

    ``f_ll`` (286 counts, end-of-block included) and ``f_d`` (30 counts) are the block's
    symbol frequencies, ``src_bytes`` its source bytes (1..65535), ``pos`` (0..7) the bit
    position of its header within a byte, ``huff`` the job's Huffman mode.
    """
    f_ll = list(f_ll)
    f_d = list(f_d)
    if len(f_ll) != LITLEN_SYMS or len(f_d) != DIST_SYMS:
        raise ValueError("histogram sizes")
    if not 0 <= pos <= 7:
        raise ValueError("pos outside 0..7")
    p = BlockPlan(f_ll, f_d, src_bytes, huff, pos)
    p.len_ll = code_lengths(f_ll, MAX_CODE_LEN)
    p.len_d = code_lengths(f_d, MAX_CODE_LEN)
    p.code_ll = canonical_codes(p.len_ll)
    p.code_d = canonical_codes(p.len_d)
    p.hlit = max(257, 1 + max(s for s, n in enumerate(p.len_ll) if n))
    p.hdist = max(1, 1 + max(s for s, n in enumerate(p.len_d) if n))
    p.rle = run_length_code(p.len_ll[:p.hlit] + p.len_d[:p.hdist])
    p.f_cl = [0] * CL_SYMS
    for sym, _, _ in p.rle:
        p.f_cl[sym] += 1
    p.len_cl = code_lengths(p.f_cl, MAX_CL_LEN)
    p.code_cl = canonical_codes(p.len_cl)
    p.hclen = hclen_of(p.len_cl)

    # Header after BTYPE, least significant bit first; Huffman codes from their MSB.
    acc = 0
    nacc = 0

    def put(value: int, nbits: int) -> None:
        nonlocal acc, nacc
        acc |= value << nacc
        nacc += nbits

    put(p.hlit - 257, 5)
    put(p.hdist - 1, 5)
    put(p.hclen - 4, 4)
    for s in CL_ORDER[:p.hclen]:
        put(p.len_cl[s], 3)
    for sym, ev, eb in p.rle:
        put(reverse_bits(p.code_cl[sym], p.len_cl[sym]), p.len_cl[sym])
        put(ev, eb)
    p.hdr_bits = acc
    p.hdr_nbits = nacc

    data_bits = (sum(f * (p.len_ll[s] + XL[s]) for s, f in enumerate(f_ll) if f)
                 + sum(f * (p.len_d[s] + XD[s]) for s, f in enumerate(f_d) if f))
    cl_bits = sum(f * (p.len_cl[s] + CL_EXTRA[s]) for s, f in enumerate(p.f_cl) if f)
    p.cost_dynamic = 3 + 5 + 5 + 4 + 3 * p.hclen + cl_bits + data_bits
    if p.cost_dynamic != 3 + p.hdr_nbits + data_bits:
        raise AssertionError("header bits and dynamic cost disagree")
    p.cost_fixed = fixed_cost(f_ll, f_d)
    p.cost_stored = stored_cost(pos, src_bytes)
    p.btype = choose_btype(huff, p.cost_stored, p.cost_fixed, p.cost_dynamic)
    return p


def choose_btype(huff: int, cost_stored: int, cost_fixed: int, cost_dynamic: int) -> int:
    """Block type under ``huff`` ("Block type")."""
    if huff == Huff.FIXED:
        return BT_FIXED
    if huff == Huff.DYNAMIC:
        return BT_DYNAMIC
    if huff == Huff.AUTO:
        if cost_stored < min(cost_fixed, cost_dynamic):
            return BT_STORED
        return BT_FIXED if cost_fixed <= cost_dynamic else BT_DYNAMIC
    raise ValueError(f"huff {huff}")


@dataclass
class SegmentBlock:
    """One block of a segment as the model codes it."""

    tokens: List[Token]
    src_offset: int  # offset of the block's first source byte within the segment
    plan: Optional[BlockPlan]  # None under huff = fixed (no table is built)

    @property
    def btype(self) -> int:
        return BT_FIXED if self.plan is None else self.plan.btype


def plan_segment(tokens: Sequence[Token], tb: int, huff: int) -> List[SegmentBlock]:
    """Blocks of a segment with their plans; ``pos`` starts at 0 and follows the chosen
    types. Under ``huff = fixed`` no plan is made."""
    out = []
    pos = 0
    off = 0
    for blk in cut_blocks(tokens, tb):
        f_ll, f_d, nbytes = histograms(blk)
        plan = None
        if huff != Huff.FIXED:
            plan = plan_block(f_ll, f_d, nbytes, huff, pos)
            pos = plan.next_pos
        out.append(SegmentBlock(blk, off, plan))
        off += nbytes
    return out
