"""Segment split of a compress job, as the compression algorithm page ("Segment split") states
it, written here for the tests that place data at segment boundaries or predict which jobs split.

``split(cfg, n_bytes, lanes, prime)`` returns the segments ``(seg_start, seg_len, prime_len)``.
It is a second reading of the specification, independent of the reference model's: a test that
uses it also checks that the model's segment count agrees.
"""

from typing import List, Tuple

SEG_MIN = 32768
STAGGER_SHIFT = 5


def segment_count(cfg, n_bytes: int, lanes: int) -> int:
    """Segment count ``n``: the largest of 4, 2, 1 within the clamped request and the length."""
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
