"""Tokenization of one compress segment at level best (compression algorithm page, "Level best").

The windows, hashability, bank arbitration, serve and drop rules, priming order, invalidation
and early end are those of the other levels (``compress.tokenize``); level best replaces the
two-slot buckets with ``H / 4`` eight-slot chains indexed by the chain hash
``hb = (h12 ^ (h12 >> HB_W)) & (H/4 - 1)`` with ``HB_W = HASH_W - 2`` (bank ``hb & (B - 1)``,
chain index ``hb >> BANK_W``), and the one-position lazy selection with a two-position one:

- a served position of a search window has the usable slots of its chain (valid, distance
  1 .. WIN; a prefix of the slots, newest first); each has the compare length ``LB``, the
  leading equal bytes over at most ``min(SB, R)`` bytes, ``SB = 2W``;
- the candidate is found by a scan in slot order: a strictly larger ``LB`` replaces the best
  so far, and the scan stops once the best reaches ``NICE' = max(NICE, 3)``; the position has
  a match when ``LB >= 3``;
- at the cursor ``q`` with a match and ``LB(q) < GOOD' = max(GOOD, 3)``, a strictly larger
  ``LB`` at ``q + 1`` or at ``q + 2`` makes ``q`` a literal; otherwise the match is taken.

The chain table does not depend on ``NICE`` and ``GOOD`` (winners are inserted whatever is
selected), so ``chain_candidates`` gives every served position's usable candidates once and
``select_best`` the tokens for any pair of lengths (the register measurement uses it).
"""

from dataclasses import dataclass
from typing import Dict, List, Optional, Tuple

from .codes import MAX_MATCH, MIN_MATCH
from .config import Config

CHAIN_SLOTS = 8  # slots of a chain, slot 0 the newest
BEST_NICE_RESET = 258  # BEST_NICE.NICE_LEN after reset (register map)
BEST_GOOD_RESET = 258  # BEST_GOOD.GOOD_LEN after reset (register map)
LEN_FIELD_MASK = 0x1FF  # NICE_LEN and GOOD_LEN are bits [8:0] of their registers


@dataclass(frozen=True)
class BestLengths:
    """The two registers level best reads when a lane takes a segment (bits [8:0] each)."""

    nice: int = BEST_NICE_RESET
    good: int = BEST_GOOD_RESET

    def __post_init__(self) -> None:
        for name in ("nice", "good"):
            v = getattr(self, name)
            if not 0 <= v <= LEN_FIELD_MASK:
                raise ValueError(f"{name}={v} outside the 9-bit field")


@dataclass
class ChainScan:
    """What the chain search gives for one segment, before selection."""

    # Per served position of a search window: its usable candidates in slot order, each as
    # (LB, distance); an empty list for a served position without a usable slot.
    cands: Dict[int, List[Tuple[int, int]]]
    drops: int  # dropped hashable positions, prime and search windows (HASH_BANK_DROP)
    chain_depth: int  # usable slots summed over the served positions of search windows
    sb: int  # compare bytes SB = 2W
    cut: int = 0  # served search positions with a valid slot that is not usable (past WIN)
    # served search positions with a slot past WIN whose distance modulo 4 * WIN (the lane's
    # stored position width, 2^POS_W) is 1 .. WIN
    alias: int = 0


def chain_hash(b0: int, b1: int, b2: int, cfg: Config) -> int:
    """Chain hash ``hb`` of the three bytes at a position."""
    hb_w = cfg.hash_w - 2
    h12 = ((b0 << 4) ^ (b1 << 2) ^ b2 ^ (b0 >> 4)) & 0xFFF
    return (h12 ^ (h12 >> hb_w)) & (cfg.hash_buckets // 4 - 1)


def _leading_equal(s: bytes, a: int, b: int, limit: int) -> int:
    n = 0
    while n < limit and s[a + n] == s[b + n]:
        n += 1
    return n


def chain_candidates(src: bytes, cfg: Config, seg_start: int, seg_end: int, prime_len: int,
                     trace=None) -> ChainScan:
    """Chain table walk of the segment ``[seg_start, seg_end)`` with ``prime_len`` bytes.

    ``trace`` (``compress.SegmentTrace``) collects winners, served and dropped positions.
    """
    from .compress import lane_windows  # the windows are shared with the other levels

    if not (0 <= prime_len <= seg_start and seg_start - prime_len <= seg_end <= len(src)):
        raise ValueError("segment outside the source")
    p0 = seg_start - prime_len
    s = bytes(src[:seg_end])
    win = cfg.cwin_bytes
    sb = 2 * cfg.clane_bytes
    bank_mask = cfg.hash_banks - 1
    nchains = cfg.hash_buckets // 4
    last_hashable = seg_end - 3
    hb_w = cfg.hash_w - 2
    cmask = nchains - 1
    hashes = {}
    for p in range(p0, last_hashable + 1):
        b0 = s[p]
        h12 = ((b0 << 4) ^ (s[p + 1] << 2) ^ s[p + 2] ^ (b0 >> 4)) & 0xFFF
        hashes[p] = (h12 ^ (h12 >> hb_w)) & cmask

    chains: List[List[int]] = [[] for _ in range(nchains)]  # valid slots, newest first
    drops = 0
    depth = 0
    cut = 0
    alias = 0
    cands: Dict[int, List[Tuple[int, int]]] = {}
    _, windows = lane_windows(seg_start, seg_end, prime_len, cfg)
    for _, wfirst, wend in windows:
        winners = {}  # bank -> (chain hash, chain as read, winner position)
        for p in range(wfirst, min(wend, last_hashable + 1)):
            hb = hashes[p]
            bank = hb & bank_mask
            w = winners.get(bank)
            if w is None:
                w = (hb, chains[hb], p)
                winners[bank] = w
                if trace is not None:
                    trace.winners.append(p)
            if w[0] != hb:
                drops += 1
                if trace is not None:
                    trace.dropped.append(p)
                continue
            if trace is not None:
                trace.served.append(p)
            if p < seg_start:
                continue  # prime positions take no candidates
            usable = [1 <= p - c <= win for c in w[1]]
            u = 0
            while u < len(usable) and usable[u]:
                u += 1
            if any(usable[u:]):
                raise AssertionError(f"usable chain slots of position {p} are not a prefix")
            depth += u
            if u < len(usable):
                cut += 1
                if any(1 <= (p - c) % (4 * win) <= win for c in w[1][u:]):
                    alias += 1
            limit = min(sb, seg_end - p)
            cands[p] = [(_leading_equal(s, c, p, limit), p - c) for c in w[1][:u]]
        # Update after every read of the window: each winner's chain shifts by one slot.
        for hb, old, wpos in winners.values():
            chains[hb] = [wpos] + old[:CHAIN_SLOTS - 1]
    return ChainScan(cands, drops, depth, sb, cut, alias)


def pick_candidate(cl: List[Tuple[int, int]], nice: int,
                   events: Optional[Dict[str, int]] = None,
                   min_match: int = MIN_MATCH) -> Optional[Tuple[int, int]]:
    """The scan of the usable slots: (LB, distance) of the candidate, or None without one.

    ``events`` counts ``nice_stop`` (the scan stopped with a strictly longer compare length
    among the slots left) and ``tie`` (a later slot with the chosen compare length).
    ``min_match`` (4 for LZ4) raises the stop value to ``max(NICE, min_match)``."""
    nice_c = max(nice, min_match)
    best = None
    for j, c in enumerate(cl):
        if best is None or c[0] > best[0]:
            best = c
        if best[0] >= nice_c:
            if events is not None and any(x[0] > best[0] for x in cl[j + 1:]):
                events["nice_stop"] = events.get("nice_stop", 0) + 1
            break
    if events is not None and best is not None and best[0] >= min_match:
        if sum(1 for x in cl if x[0] == best[0]) > 1:
            events["slot_tie"] = events.get("slot_tie", 0) + 1
    return best


def select_best(scan: ChainScan, src: bytes, seg_start: int, seg_end: int,
                lengths: BestLengths = BestLengths(),
                events: Optional[Dict[str, int]] = None, min_match: int = MIN_MATCH,
                start_margin: int = 0, tail_literals: int = 0) -> list:
    """Tokens of the segment from its chain scan with ``NICE`` and ``GOOD``.

    ``events`` (for the tests' coverage checks) counts the cases of the scan and of the
    selection: ``depth<u>`` served positions with ``u`` usable slots, ``nice_stop``,
    ``slot_tie``, ``defer1`` / ``defer2`` (a literal because of a longer match at q + 1 / only
    at q + 2), ``lazy_tie`` (a match taken with an equal compare length at q + 1 or q + 2),
    ``good_skip`` (a match taken at LB >= GOOD' with a longer one at q + 1 or q + 2) and
    ``long`` (matches extended past SB). ``min_match``, ``start_margin`` and
    ``tail_literals`` are the LZ4 rules of ``compress.tokenize`` (their defaults: Deflate)."""
    s = bytes(src[:seg_end])
    match: Dict[int, Tuple[int, int]] = {}
    for p, cl in scan.cands.items():
        if events is not None:
            key = f"depth{len(cl)}"
            events[key] = events.get(key, 0) + 1
        b = pick_candidate(cl, lengths.nice, events, min_match)
        if b is not None and b[0] >= min_match and seg_end - p >= start_margin:
            match[p] = b

    def count(name):
        if events is not None:
            events[name] = events.get(name, 0) + 1
    good_c = max(lengths.good, min_match)
    tokens = []
    q = seg_start
    while q < seg_end:
        m = match.get(q)
        if m is None:
            tokens.append(("L", s[q]))
            q += 1
            continue
        lb, dist = m
        m1 = match.get(q + 1)
        m2 = match.get(q + 2)
        longer1 = m1 is not None and m1[0] > lb
        longer2 = m2 is not None and m2[0] > lb
        if lb < good_c and (longer1 or longer2):
            count("defer1" if longer1 else "defer2")
            tokens.append(("L", s[q]))
            q += 1
            continue
        if longer1 or longer2:
            count("good_skip")
        elif (m1 is not None and m1[0] == lb) or (m2 is not None and m2[0] == lb):
            count("lazy_tie")
        limit = min(MAX_MATCH, seg_end - q - tail_literals)
        if lb < min(scan.sb, seg_end - q):
            length = min(lb, limit)
        else:
            known = min(lb, limit)  # lb > limit only under the LZ4 length limit
            length = known + _common_from(s, q, q - dist, known, limit)
            if length > scan.sb:
                count("long")
        tokens.append(("M", length, dist))
        q += length
    return tokens


def _common_from(s: bytes, a: int, b: int, start: int, limit: int) -> int:
    """Further common bytes of s[a:] and s[b:] from offset ``start``, the total at most
    ``limit`` (a, b may overlap)."""
    n = start
    step = 32
    while n + step <= limit and s[a + n:a + n + step] == s[b + n:b + n + step]:
        n += step
    while n < limit and s[a + n] == s[b + n]:
        n += 1
    return n - start


def tokenize_best(src: bytes, cfg: Config, seg_start: int, seg_end: int, prime_len: int,
                  lengths: BestLengths = BestLengths(), trace=None, min_match: int = MIN_MATCH,
                  start_margin: int = 0, tail_literals: int = 0):
    """Tokens, drop count and chain depth of a segment at level best."""
    scan = chain_candidates(src, cfg, seg_start, seg_end, prime_len, trace)
    toks = select_best(scan, src, seg_start, seg_end, lengths, None, min_match, start_margin,
                       tail_literals)
    return toks, scan.drops, scan.chain_depth
