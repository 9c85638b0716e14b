"""Segment split of a compress job, as the compression algorithm page ("Segment split") states
it, written here for the tests that place data at segment boundaries or predict which jobs split.

``split(cfg, n_bytes, lanes, prime)`` returns the segments ``(seg_start, seg_len, prime_len)``.
It is a second reading of the specification, independent of the reference model's: a test that
uses it also checks that the model's segments agree. The page's count and weight tables are
typed here from the page.

The rule: ``r`` = the requested count (``NUM_CLANES`` for lanes = 0, clamped to
``NUM_CLANES``; a count without rows of its own uses the next smaller one),
``p = min(prime, CWIN_BYTES)``; ``n`` = the count of the first row ``(A, B, n)`` of the
table for ``r`` with ``N >= A * SEG_MIN + B * p``, else 1; every segment but
the first is primed with ``p``; ``T = N + (n - 1) * p``, ``work_k = (T * w[n][k]) >> 10`` for
``k < n - 1``; ``seg_len_0 = work_0``, ``seg_len_k = work_k - p``, the last segment the rest.
"""

from typing import List, Tuple

SEG_MIN = 32768
WGT_SHIFT = 10

# The page's tables (the same for both configurations): the count rows of each requested
# count (r = 3 uses those of r = 2) and the weights of each segment count, in 1/1024 of T.
COUNTS = {
    1: (),
    2: ((5, 2, 4), (4, 2, 3), (2, 1, 2)),
    4: ((19, 4, 8), (12, 7, 6), (11, 7, 5), (5, 2, 4), (4, 2, 3), (2, 1, 2)),
}
WEIGHTS = {
    2: (512, 512),
    3: (280, 330, 414),
    4: (205, 236, 271, 312),
    5: (186, 213, 244, 279, 102),
    6: (126, 194, 217, 250, 147, 90),
    8: (109, 130, 118, 197, 106, 138, 143, 83),
}


def _requested(cfg, lanes: int) -> int:
    r = cfg.num_clanes if lanes == 0 else min(lanes, cfg.num_clanes)
    while r not in COUNTS:
        r -= 1
    return r


def segment_count(cfg, n_bytes: int, lanes: int, prime: int = 0) -> int:
    """Segment count ``n`` of a job of ``n_bytes`` with the ``lanes`` and ``prime`` fields."""
    p = min(prime, cfg.cwin_bytes)
    for a, b, n in COUNTS[_requested(cfg, lanes)]:
        if n_bytes >= a * SEG_MIN + b * p:
            return n
    return 1


def split(cfg, n_bytes: int, lanes: int, prime: int) -> List[Tuple[int, int, int]]:
    n = segment_count(cfg, n_bytes, lanes, prime)
    if n == 1:
        return [(0, n_bytes, 0)]
    p = min(prime, cfg.cwin_bytes)
    w = WEIGHTS[n]
    assert len(w) == n and sum(w) == 1 << WGT_SHIFT, f"weights of {n} segments: {w}"
    t = n_bytes + (n - 1) * p
    lens = [((t * w[k]) >> WGT_SHIFT) - (p if k else 0) for k in range(n - 1)]
    lens.append(n_bytes - sum(lens))
    out = []
    start = 0
    for k, ln in enumerate(lens):
        assert ln > 0, f"segment {k} of {n_bytes} bytes has length {ln}"
        out.append((start, ln, p if k else 0))
        start += ln
    return out


def count_steps(cfg, lanes: int, prime: int = 0, n_max_len: int = 64 * SEG_MIN):
    """Every job length at which the segment count changes, up to ``n_max_len``: a list of
    ``(N, n_below, n_at)``, where jobs of ``N - 1`` bytes get ``n_below`` segments and jobs of
    ``N`` bytes ``n_at``. Found by bisection over ``segment_count`` (so it holds for any rule of
    the page's form, where the count is a step function of the length)."""
    steps = []
    lo = 1
    n_lo = segment_count(cfg, lo, lanes, prime)
    grain = SEG_MIN // 16
    probe = lo
    while probe < n_max_len:
        nxt = probe + grain
        n_nxt = segment_count(cfg, nxt, lanes, prime)
        if n_nxt != n_lo:
            a, b = probe, nxt  # count n_lo at a, another at b
            while b - a > 1:
                mid = (a + b) // 2
                if segment_count(cfg, mid, lanes, prime) == n_lo:
                    a = mid
                else:
                    b = mid
            steps.append((b, n_lo, segment_count(cfg, b, lanes, prime)))
            n_lo = segment_count(cfg, b, lanes, prime)
            probe = b
            continue
        probe = nxt
    return steps


def seg_max(cfg) -> int:
    """The largest segment count of any job in the configuration (up to ``64 * SEG_MIN``
    bytes)."""
    return max(segment_count(cfg, 64 * SEG_MIN, lanes, 0) for lanes in (0, 1, 2, 4))
