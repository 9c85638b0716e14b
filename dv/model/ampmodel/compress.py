"""Tokenization of one compress segment, as the compression algorithm page defines it.

The definition is sequential and bit-exact: the prime positions are processed first, in prime
windows of ``2W`` aligned so that the last one ends at ``seg_start`` (section "Priming"), then
the segment's own positions in search windows of ``W = clane_bytes`` from ``seg_start``
(``lane_windows``); per window each hash bank has one winner (the hashable position with the
smallest offset in the window), whose bucket is read as it stands after all earlier windows'
updates; positions of the window with the winner's bank and bucket index are served with the two
slots read, the other positions of that bank are dropped (counted). Each winner's bucket then
takes the winner in slot 0 and the old slot 0 in slot 1. Prime positions take no candidates
and produce no token. Matches come from the usable candidate
with the larger compare length over the first eight bytes (``L8``; slot 0 on a tie), extended to
at most 258 bytes when ``L8 = 8``. Selection is greedy (level fast) or one-position lazy on
``L8`` (level default). Level best (eight-slot chains, two-position lazy selection) is in
``compress_best``; ``tokenize`` hands such segments to it.

Three parameters carry the LZ4 rules (compression algorithm page, "LZ4 compression") and leave
the Deflate tokens unchanged at their defaults: ``min_match`` (a match needs a compare length of
at least this, 3 for Deflate, 4 for LZ4), ``start_margin`` (a position ``p`` has a match only
when ``seg_end - p >= start_margin``; 0: always) and ``tail_literals`` (the length limit is
``min(258, seg_end - p - tail_literals)``).

A token is ``('L', byte)`` or ``('M', length, distance)``.
"""

from dataclasses import dataclass, field
from typing import List, Optional, Sequence, Tuple

from . import compress_best
from .codes import MAX_MATCH, MIN_MATCH, Level
from .config import Config

Token = Tuple

L8_BYTES = 8  # bytes stored with a candidate and compared first


def hash3(b0: int, b1: int, b2: int, cfg: Config) -> int:
    """Hash of the three bytes at a position (``h`` of the specification)."""
    h12 = ((b0 << 4) ^ (b1 << 2) ^ b2 ^ (b0 >> 4)) & 0xFFF
    return (h12 ^ (h12 >> cfg.hash_w)) & (cfg.hash_buckets - 1)


def common_prefix(s: bytes, a: int, b: int, limit: int) -> int:
    """Length of the common prefix of s[a:] and s[b:], at most ``limit`` (a, b may overlap)."""
    n = 0
    step = 32
    while n + step <= limit and s[a + n:a + n + step] == s[b + n:b + n + step]:
        n += step
    while n < limit and s[a + n] == s[b + n]:
        n += 1
    return n


def lane_windows(seg_start: int, seg_end: int, prime_len: int,
                 cfg: Config) -> Tuple[int, List[Tuple[int, int, int]]]:
    """Windows of a segment in processing order, as ``(g, [(origin, first, end), ...])``.

    ``g`` is the start of prime window 0 (``P0 - pad``; ``P0`` without a prime), the lane's
    position 0. Each window covers the positions ``[first, end)`` (possibly none); ``origin`` is
    the window's unclipped start (``g + 2W j`` for prime window ``j``, ``seg_start + W w`` for
    search window ``w``). Prime windows: ``pad = (2W - prime_len mod 2W) mod 2W``,
    ``NP = (prime_len + pad) / 2W``, window ``j`` holds ``g + 2W j + i`` (``i < 2W``) with
    ``P0 <= p < seg_end``. Search windows hold ``seg_start + W w + i`` (``i < W``) below
    ``seg_end``; there are none when ``seg_end <= seg_start`` (an early end inside the prime).
    """
    width = cfg.clane_bytes
    p0 = seg_start - prime_len
    out: List[Tuple[int, int, int]] = []
    g = p0
    if prime_len:
        w2 = 2 * width
        pad = (w2 - prime_len % w2) % w2
        g = p0 - pad
        for j in range((prime_len + pad) // w2):
            org = g + w2 * j
            first = max(org, p0)
            out.append((org, first, max(first, min(org + w2, seg_end))))
    for org in range(seg_start, seg_end, width):
        out.append((org, org, min(org + width, seg_end)))
    return g, out


@dataclass
class SegmentTrace:
    """Per-position detail of a tokenization (for debugging and directed checks)."""

    served: List[int] = field(default_factory=list)
    dropped: List[int] = field(default_factory=list)
    winners: List[int] = field(default_factory=list)
    chain_depth: int = 0  # level best: usable chain slots of the served search positions


def tokenize(src: bytes, cfg: Config, level: int = Level.FAST, seg_start: int = 0,
             seg_end: Optional[int] = None, prime_len: int = 0,
             trace: Optional[SegmentTrace] = None,
             best: Optional["compress_best.BestLengths"] = None, min_match: int = MIN_MATCH,
             start_margin: int = 0, tail_literals: int = 0) -> Tuple[List[Token], int]:
    """Tokens and drop count of the segment ``[seg_start, seg_end)`` with ``prime_len`` bytes.

    ``src`` is the job's source; the lane sees ``src[P0 .. seg_end-1]`` with
    ``P0 = seg_start - prime_len``; ``P0 <= seg_end < seg_start`` is an early end inside the
    prime (no token). Returns ``(tokens, drops)``. ``level`` 3, which descriptor validation
    rejects, selects one-position lazy evaluation as the lane does. At level best ``best``
    gives ``BEST_NICE`` and ``BEST_GOOD`` (their reset values when None) and ``trace`` also
    takes the chain depth. ``min_match``, ``start_margin`` and ``tail_literals``: the LZ4
    rules of the module docstring (their defaults give the Deflate tokens).
    """
    src = bytes(src)
    if seg_end is None:
        seg_end = len(src)
    if level == Level.BEST:
        toks, drops, depth = compress_best.tokenize_best(
            src, cfg, seg_start, seg_end, prime_len,
            best if best is not None else compress_best.BestLengths(), trace,
            min_match, start_margin, tail_literals)
        if trace is not None:
            trace.chain_depth = depth
        return toks, drops
    # seg_end below seg_start: an early end inside the prime (the stream ended after
    # D = seg_end - P0 bytes); the prime windows keep the alignment of prime_len.
    if not (0 <= prime_len <= seg_start and seg_start - prime_len <= seg_end <= len(src)):
        raise ValueError("segment outside the source")
    p0 = seg_start - prime_len
    nbanks = cfg.hash_banks
    bank_mask = nbanks - 1
    win = cfg.cwin_bytes
    s = src[:seg_end]  # bytes at or past seg_end do not exist for the lane

    # Hash of every hashable position (p + 3 <= seg_end).
    last_hashable = seg_end - 3
    hashes = {}
    hashw = cfg.hash_w
    hmask = cfg.hash_buckets - 1
    for p in range(p0, last_hashable + 1):
        b0 = s[p]
        h12 = ((b0 << 4) ^ (s[p + 1] << 2) ^ s[p + 2] ^ (b0 >> 4)) & 0xFFF
        hashes[p] = (h12 ^ (h12 >> hashw)) & hmask

    slot0: List[Optional[int]] = [None] * cfg.hash_buckets
    slot1: List[Optional[int]] = [None] * cfg.hash_buckets
    drops = 0
    # Match of each position of the segment: (L8, distance), or None.
    best: dict = {}

    _, windows = lane_windows(seg_start, seg_end, prime_len, cfg)
    for _, wfirst, wend in windows:
        winners = {}  # bank -> (bucket, slot 0 read, slot 1 read, winner)
        for p in range(wfirst, min(wend, last_hashable + 1)):
            h = hashes[p]
            bank = h & bank_mask
            w = winners.get(bank)
            if w is None:
                w = (h, slot0[h], slot1[h], p)
                winners[bank] = w
                if trace is not None:
                    trace.winners.append(p)
            if w[0] != h:
                drops += 1
                if trace is not None:
                    trace.dropped.append(p)
                continue
            if trace is not None:
                trace.served.append(p)
            if p < seg_start:
                continue  # prime positions produce no token
            rem = seg_end - p
            k = min(L8_BYTES, rem)
            cur = s[p:p + k]
            choice = None
            for c in (w[1], w[2]):  # slot 0 first: it wins a tie
                if c is None or not 1 <= p - c <= win:
                    continue
                if s[c:c + k] == cur:
                    l8 = k
                else:
                    l8 = 0
                    while s[c + l8] == cur[l8]:
                        l8 += 1
                if choice is None or l8 > choice[0]:
                    choice = (l8, p - c)
            if choice is not None and choice[0] >= min_match and rem >= start_margin:
                best[p] = choice
        # Update after every read of the window: one read-modify-write per bank.
        for h, old0, _, wpos in winners.values():
            slot1[h] = old0
            slot0[h] = wpos

    tokens: List[Token] = []
    q = seg_start
    lazy = level != Level.FAST
    while q < seg_end:
        m = best.get(q)
        if m is None:
            tokens.append(("L", s[q]))
            q += 1
            continue
        if lazy and q + 1 < seg_end:
            m1 = best.get(q + 1)
            if m1 is not None and m1[0] > m[0]:
                tokens.append(("L", s[q]))
                q += 1
                continue
        l8, dist = m
        limit = min(MAX_MATCH, seg_end - q - tail_literals)
        if l8 < L8_BYTES:
            length = min(l8, limit)
        else:
            length = common_prefix(s, q, q - dist, limit)
        tokens.append(("M", length, dist))
        q += length
    return tokens, drops


def token_word(tok: Token) -> int:
    """The 24-bit amp_pkg::token_t of a token."""
    if tok[0] == "L":
        return tok[1] << 15
    return (1 << 23) | ((tok[1] - MIN_MATCH) << 15) | (tok[2] - 1)


def word_token(word: int) -> Token:
    """A token from its 24-bit amp_pkg::token_t."""
    if word >> 23 & 1:
        return ("M", ((word >> 15) & 0xFF) + MIN_MATCH, (word & 0x7FFF) + 1)
    return ("L", (word >> 15) & 0xFF)


def expand(tokens: Sequence[Token], history: bytes = b"") -> bytes:
    """Bytes a token list stands for (LZ77 decoding), after ``history``."""
    out = bytearray(history)
    for t in tokens:
        if t[0] == "L":
            out.append(t[1])
        else:
            _, length, dist = t
            start = len(out) - dist
            if start < 0:
                raise ValueError("distance beyond the history")
            for j in range(length):
                out.append(out[start + j])
    return bytes(out[len(history):])


def token_bytes(tok: Token) -> int:
    """Source bytes a token covers."""
    return 1 if tok[0] == "L" else tok[1]
