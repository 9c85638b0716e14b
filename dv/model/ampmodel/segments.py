"""Segment split of a compress job (compression algorithm page, "Segment split").

``segment_plan(src_len, lanes, prime, cfg)`` gives the segments as
``(seg_start, seg_len, prime_len)``, a pure function of the descriptor and the configuration:

1. requested count ``r = NUM_CLANES`` for lanes = 0 (auto), else ``lanes``, clamped to
   ``NUM_CLANES``; ``p = min(prime, CWIN_BYTES)``;
2. ``n`` = the count of the first row ``(A, B, n)`` of the count table for ``r``
   with ``N >= A * SEG_MIN + B * p``, else 1;
3. every segment but the first is primed with ``p`` (none when ``n = 1``);
4. ``T = N + (n - 1) p``; ``work_k = (T * w[n][k]) >> WGT_SHIFT`` for ``k < n - 1``;
   ``seg_len_0 = work_0``, ``seg_len_k = work_k - p`` (0 < k < n - 1), the last takes the rest.

The tables were chosen on the conveyor timing model (dv/model/timing) and are typed from the
page; the count thresholds make every segment at least ``SEG_MIN`` long for every prime.
"""

from typing import Dict, List, NamedTuple, Tuple

from .config import Config

SEG_MIN = 32768
WGT_SHIFT = 10
WGT_ONE = 1 << WGT_SHIFT

# Count tables: per requested count r, rows (A, B, n) in order; the first row with
# N >= A * SEG_MIN + B * p gives n, none gives 1.
CountTable = Dict[int, Tuple[Tuple[int, int, int], ...]]
# Weight tables: per segment count n, the n weights in 1/1024 of the work T (sum 1024).
WeightTable = Dict[int, Tuple[int, ...]]

# Both configurations use the same tables; a configuration with fewer lanes reaches only the
# rows of its clamped r.
COUNTS: CountTable = {
    1: (),
    2: ((5, 2, 4), (4, 2, 3), (2, 1, 2)),
    4: ((19, 4, 8), (12, 7, 6), (11, 7, 5), (5, 2, 4), (4, 2, 3), (2, 1, 2)),
}
WEIGHTS: WeightTable = {
    2: (512, 512),
    3: (280, 330, 414),
    4: (205, 236, 271, 312),
    5: (186, 213, 244, 279, 102),
    6: (126, 194, 217, 250, 147, 90),
    8: (109, 130, 118, 197, 106, 138, 143, 83),
}


class Segment(NamedTuple):
    seg_start: int
    seg_len: int
    prime_len: int

    @property
    def seg_end(self) -> int:
        return self.seg_start + self.seg_len


def requested(lanes: int, cfg: Config) -> int:
    r = cfg.num_clanes if lanes == 0 else lanes
    r = min(r, cfg.num_clanes)
    # A count without rows of its own (r = 3) uses those of the next smaller one.
    while r not in COUNTS:
        r -= 1
    return r


def segment_count(src_len: int, lanes: int, prime: int, cfg: Config) -> int:
    p = min(prime, cfg.cwin_bytes)
    for a, b, n in COUNTS[requested(lanes, cfg)]:
        if src_len >= a * SEG_MIN + b * p:
            return n
    return 1


def segment_plan(src_len: int, lanes: int, prime: int, cfg: Config) -> List[Segment]:
    """Segments of a compress job of ``src_len`` bytes."""
    n = segment_count(src_len, lanes, prime, cfg)
    if n == 1:
        return [Segment(0, src_len, 0)]
    w = WEIGHTS[n]
    p = min(prime, cfg.cwin_bytes)
    t = src_len + (n - 1) * p
    lens = []
    for k in range(n - 1):
        work = (t * w[k]) >> WGT_SHIFT
        lens.append(work - (p if k else 0))
    lens.append(src_len - sum(lens))
    out = []
    start = 0
    for k, ln in enumerate(lens):
        prime_len = 0 if k == 0 else p
        if ln < SEG_MIN or prime_len > start:
            raise AssertionError(f"segment {k} of {lens}: length or prime outside the rule")
        out.append(Segment(start, ln, prime_len))
        start += ln
    return out
