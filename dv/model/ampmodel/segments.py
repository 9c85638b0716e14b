"""Segment split of a compress job (compression algorithm page, "Segment split").

``segment_plan(src_len, lanes, prime, cfg)`` gives the segments as
``(seg_start, seg_len, prime_len)``, a pure function of the descriptor and the configuration:

1. requested count ``r = NUM_CLANES`` for lanes = 0 (auto), else ``lanes``, clamped to
   ``NUM_CLANES``;
2. ``n`` = the largest of 4, 2, 1 with ``n <= r`` and ``n = 1`` or ``N >= n * SEG_MIN``;
3. ``p = min(prime, WIN)`` when ``n > 1``, else 0; every segment but the first is primed with p;
4. ``D = N >> STAGGER_SHIFT``, ``T = N + (n-1) p - D n(n-1)/2``, ``W = T >> log2(n)``,
   ``seg_len[0] = W``, ``seg_len[k] = W + k D - p`` (0 < k < n-1), the last takes the rest.
"""

from typing import List, NamedTuple

from .config import Config

SEG_MIN = 32768
STAGGER_SHIFT = 5
SEG_COUNTS = (4, 2, 1)


class Segment(NamedTuple):
    seg_start: int
    seg_len: int
    prime_len: int

    @property
    def seg_end(self) -> int:
        return self.seg_start + self.seg_len


def segment_count(src_len: int, lanes: int, cfg: Config) -> int:
    r = cfg.num_clanes if lanes == 0 else lanes
    r = min(r, cfg.num_clanes)
    for n in SEG_COUNTS:
        if n <= r and (n == 1 or src_len >= n * SEG_MIN):
            return n
    raise ValueError(f"no segment count for lanes={lanes}")


def segment_plan(src_len: int, lanes: int, prime: int, cfg: Config) -> List[Segment]:
    """Segments of a compress job of ``src_len`` bytes."""
    n = segment_count(src_len, lanes, cfg)
    if n == 1:
        return [Segment(0, src_len, 0)]
    p = min(prime, cfg.cwin_bytes)
    d = src_len >> STAGGER_SHIFT
    t = src_len + (n - 1) * p - d * (n * (n - 1) // 2)
    w = t >> (n.bit_length() - 1)
    lens = [w] + [w + k * d - p for k in range(1, n - 1)]
    lens.append(src_len - sum(lens))
    out = []
    start = 0
    for k, ln in enumerate(lens):
        prime_len = 0 if k == 0 else p
        if ln <= 0 or prime_len > start:
            raise AssertionError(f"segment {k} of {lens}: length or prime outside the rule")
        out.append(Segment(start, ln, prime_len))
        start += ln
    return out
