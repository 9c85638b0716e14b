"""Segment split of a compress job, as the compression algorithm page ("Segment split") states
it, written here for the tests that place data at segment boundaries or predict which jobs split.

``split(cfg, n_bytes, lanes, prime)`` returns the segments ``(seg_start, seg_len, prime_len)``.
It is a second reading of the specification, independent of the reference model's: a test that
uses it also checks that the model's segment count agrees.
"""

from typing import List, Tuple

SEG_MIN = 32768
STAGGER_SHIFT = 5


def segment_count(cfg, n_bytes: int, lanes: int, prime: int = 0) -> int:
    """Segment count ``n``: the largest of 4, 2, 1 within the clamped request and the length
    (``prime`` does not enter it)."""
    r = cfg.num_clanes if lanes == 0 else min(lanes, cfg.num_clanes)
    for n in (4, 2, 1):
        if n <= r and (n == 1 or n_bytes >= n * SEG_MIN):
            return n
    return 1


def split(cfg, n_bytes: int, lanes: int, prime: int) -> List[Tuple[int, int, int]]:
    n = segment_count(cfg, n_bytes, lanes)
    if n == 1:
        return [(0, n_bytes, 0)]
    p = min(prime, cfg.cwin_bytes)
    d = n_bytes >> STAGGER_SHIFT
    t = n_bytes + (n - 1) * p - d * (n * (n - 1) // 2)
    w = t >> (n.bit_length() - 1)
    lens = [w] + [w + k * d - p for k in range(1, n - 1)]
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
