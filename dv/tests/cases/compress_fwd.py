"""Checks of prime forwarding and of the lane limit of a compress job at the top level, from the
segment unit page ("Throughput and the segment conveyor", *Prime forwarding*) and the
compression page ("Segment split").

Forwarding: of segment ``k``'s prime (``k >= 1``), the last ``F_k = min(prime_len, 8192)``
bytes cross the read port once per job, so a job that completes reads
``N + sum over k >= 1 of (prime_len_k - F_k)`` bytes of its source. ``source_reads`` counts the
bytes of ``[lo, hi)`` that the host memory served in the job's read bursts (each burst clipped
to the range) and how many of them were served more than once. AXI bursts are whole beats, so
each place where one feeder's read range starts or ends inside a beat can add up to one beat of
bytes read twice: ``edge_slack`` allows one beat per range end (the job's two ends, and per
later segment its prime's start, the start of its forwarded part and its own start).

Lane limit: a job with ``lanes = r`` holds at most ``r`` lanes at once (``r`` as in the split,
clamped to the configuration's lanes). ``max_lanes_at_once`` takes the job's segments as the
match lanes took them (``FeedWatch``: from the segment command to its final byte beat) and
returns the largest number of distinct lanes with one of them open at the same time.
"""

from typing import List, Sequence, Tuple

FWD_BYTES = 8192  # forwarded part of each later segment's prime, both configurations


def forwarded(segs: Sequence[Tuple[int, int, int]]) -> int:
    """Bytes of the job's primes that are not read again."""
    return sum(min(p, FWD_BYTES) for _, _, p in segs[1:])


def expected_reads(n_bytes: int, segs: Sequence[Tuple[int, int, int]]) -> int:
    """Source bytes a job of ``segs`` reads when it completes (no preset dictionary)."""
    return n_bytes + sum(p - min(p, FWD_BYTES) for _, _, p in segs[1:])


def edge_slack(segs: Sequence[Tuple[int, int, int]], beat: int) -> int:
    return (2 + 3 * (len(segs) - 1)) * beat


def source_reads(mem, lo: int, hi: int, since_ps: int, until_ps: int = None):
    """(bytes served, bytes served more than once) of the source ``[lo, hi)`` in the read
    bursts whose address handshake lies in ``[since_ps, until_ps)``."""
    n = hi - lo
    diff = [0] * (n + 1)
    total = 0
    for b in mem.reads_in(lo, hi, since_ps=since_ps):
        if until_ps is not None and b.t_addr >= until_ps:
            continue
        a = max(b.start, lo) - lo
        e = min(b.end, hi) - lo
        if e <= a:
            continue
        diff[a] += 1
        diff[e] -= 1
        total += e - a
    again = 0
    level = 0
    for i in range(n):
        level += diff[i]
        if level > 1:
            again += level - 1
    return total, again


def job_feeds(watch, plan, t0_ps: int, t1_ps: int) -> List:
    """The match lanes' segments of a job that ran alone in ``[t0_ps, t1_ps]``: those whose
    command was taken in that time and whose (start, length, prime) is one of the plan's."""
    want = {tuple(s) for s in plan}
    return [f for f in watch.since(t0_ps)
            if f.t_cmd <= t1_ps and (f.seg_start, f.seg_len, f.prime_len) in want]


def max_lanes_at_once(feeds) -> int:
    """Largest number of distinct lanes with an open segment (command taken, final byte beat
    not yet) at the same time."""
    events = []
    for f in feeds:
        end = f.t_last if f.t_last is not None else float("inf")
        events.append((f.t_cmd, 1, f.lane))
        events.append((end, 0, f.lane))
    open_per_lane = {}
    best = 0
    # At equal times an end comes before a start (0 before 1): a lane that ends one segment and
    # takes the next in the same cycle holds one lane.
    for _, kind, lane in sorted(events):
        if kind:
            open_per_lane[lane] = open_per_lane.get(lane, 0) + 1
        else:
            open_per_lane[lane] -= 1
            if not open_per_lane[lane]:
                del open_per_lane[lane]
        best = max(best, len(open_per_lane))
    return best
