"""Timing model of the compression segment conveyor (a model of the design's timing, not of
its output; the output comes from ampmodel).

It predicts the cycles from doorbell to completion record of one split compress job from the
segment list of a split rule and a few rates of the design, as a fluid model stepped in ``dt``
cycles:

- the job's first segment starts ``first_start`` cycles after the doorbell (descriptor fetch,
  split); a segment's first data comes ``rd_latency`` cycles after its lane takes it, or
  ``gap`` cycles after the lane's previous search ends when the lane had one;
- one shared read channel of ``rd_rate`` B/cycle (each feeder at most ``rd_port_cap``) is
  shared max-min fair by the lanes, each asking ``prime_rate`` B/cycle while it primes and
  ``search_rate`` while it searches (every segment after the first re-reads its prime);
- segments are issued in order, each to the lowest free lane: a lane whose search side is free
  and that has fewer than ``max_inflight`` segments not yet done;
- a segment's output is ``ratio`` of its bytes, produced as it is searched and ``delay`` cycles
  later (last block: table and encode after the last search cycle); its size is final at its
  search end plus ``delay`` (or plus ``size_delay``, when the size is known before the last
  block's encode ends);
- the write channel of ``wr_rate`` B/cycle is shared max-min fair by the lanes whose head
  segment's offset is known (segments 0 .. k-1 final); a lane writes its segments in order and
  holds what it cannot write yet (the largest held amount per lane is reported);
- a segment is done ``wr_tail`` cycles after its last byte is written (last B response); the
  record follows the last done after ``record`` cycles.

Run ``python3 dv/model/timing/rate_rules.py`` for the calibration and the rated split rules.
"""

from dataclasses import dataclass, field, replace
from typing import List, Optional, Sequence, Tuple

Segments = Sequence[Tuple[int, int, int]]  # (seg_start, seg_len, prime_len)


@dataclass(frozen=True)
class Timing:
    """Rates and delays of one configuration and design point."""

    lanes: int = 4
    search_rate: float = 8.0
    prime_rate: float = 16.0
    rd_rate: float = 31.9
    rd_port_cap: float = 32.0
    rd_latency: int = 200
    first_start: int = 250
    gap: int = 0
    ratio: float = 0.55
    delay: int = 600
    size_delay: int = -1  # size final this long after the search end (-1: with the output)
    wr_rate: float = 32.0
    wr_tail: int = 220
    record: int = 9
    max_inflight: int = 2
    dt: int = 4

    def at(self, **changes) -> "Timing":
        return replace(self, **changes)


SERVER = Timing()
# Bring-up: two 4 B/cycle lanes; 8 reads outstanding of 128-byte bursts (five for the two
# feeders together, four at most for one) at 200 + 13 cycles per burst; 16 B/cycle writes.
BRINGUP = Timing(lanes=2, search_rate=4.0, prime_rate=8.0, rd_rate=5 * 128 / 213,
                 rd_port_cap=4 * 128 / 213, wr_rate=16.0, delay=600)


@dataclass
class SegTimes:
    lane: int = -1
    start: float = -1.0
    search_end: float = -1.0
    final: float = -1.0
    offset_known: float = -1.0
    last_beat: float = -1.0
    done: float = -1.0


@dataclass
class Result:
    cycles: float
    rate: float
    segs: List[SegTimes]
    max_held: List[float]
    rd_bytes: int = 0
    notes: List[str] = field(default_factory=list)


def _share(demand: List[float], total: float) -> List[float]:
    """Max-min fair shares of ``total`` for the given demands (B/cycle)."""
    alloc = [0.0] * len(demand)
    left = [i for i, d in enumerate(demand) if d > 0]
    cap = total
    while left:
        each = cap / len(left)
        small = [i for i in left if demand[i] <= each]
        if not small:
            for i in left:
                alloc[i] = each
            break
        for i in small:
            alloc[i] = demand[i]
            cap -= demand[i]
        left = [i for i in left if i not in small]
    return alloc


def simulate(segs: Segments, tm: Timing, src_len: Optional[int] = None,
             limit: int = 2_000_000) -> Result:
    """Cycles from doorbell to record of a job split into ``segs``."""
    n = len(segs)
    n_bytes = src_len if src_len is not None else sum(s[1] for s in segs)
    dt = tm.dt
    st = [SegTimes() for _ in range(n)]
    primed = [0.0] * n
    searched = [0.0] * n
    data_at = [0.0] * n
    produced = [0.0] * n
    written = [0.0] * n
    total = [tm.ratio * s[1] for s in segs]
    hist: List[List[float]] = [[] for _ in range(n)]  # searched bytes after each step
    hist_t0 = [0] * n
    lane_search = [-1] * tm.lanes
    lane_segs: List[List[int]] = [[] for _ in range(tm.lanes)]
    lane_used = [False] * tm.lanes
    lane_free_t = [0.0] * tm.lanes
    max_held = [0.0] * tm.lanes
    nxt = 0
    shift = max(0, round(tm.delay / dt))
    t = 0
    while t < limit:
        # Issue: segments in order, each to the lowest lane that can take it.
        if t >= tm.first_start:
            for ln in range(tm.lanes):
                if nxt >= n:
                    break
                if lane_search[ln] < 0 and len(lane_segs[ln]) < tm.max_inflight:
                    k = nxt
                    nxt += 1
                    st[k].lane = ln
                    st[k].start = t
                    if lane_used[ln]:
                        data_at[k] = max(t, lane_free_t[ln] + tm.gap)
                    else:
                        data_at[k] = t + tm.rd_latency
                    lane_used[ln] = True
                    lane_search[ln] = k
                    lane_segs[ln].append(k)
                    hist_t0[k] = t
        # Reads: max-min fair shares of the read channel.
        active = [lane_search[ln] for ln in range(tm.lanes)
                  if lane_search[ln] >= 0 and data_at[lane_search[ln]] <= t]
        demand = []
        for k in active:
            rate = tm.prime_rate if primed[k] < segs[k][2] else tm.search_rate
            demand.append(min(rate, tm.rd_port_cap))
        alloc = _share(demand, tm.rd_rate)
        for k, a in zip(active, alloc):
            tl = float(dt)
            if primed[k] < segs[k][2]:
                rate = a
                need = (segs[k][2] - primed[k]) / rate
                if need >= tl:
                    primed[k] += rate * tl
                    tl = 0.0
                else:
                    primed[k] = segs[k][2]
                    tl -= need
            if tl > 0:
                rate = min(a, tm.search_rate)
                need = (segs[k][1] - searched[k]) / rate
                if need > tl:
                    searched[k] += rate * tl
                else:
                    searched[k] = segs[k][1]
                    end = t + (dt - tl) + need
                    st[k].search_end = end
                    st[k].final = end + (tm.delay if tm.size_delay < 0 else tm.size_delay)
                    ln = st[k].lane
                    lane_search[ln] = -1
                    lane_free_t[ln] = end
        # Output: produced ``delay`` cycles after it is searched.
        for k in range(n):
            if st[k].start < 0:
                continue
            hist[k].append(searched[k])
            if st[k].search_end >= 0 and t + dt >= st[k].search_end + tm.delay:
                produced[k] = total[k]
            else:
                i = len(hist[k]) - 1 - shift
                produced[k] = tm.ratio * hist[k][i] if i >= 0 else 0.0
        # Offsets: segment k's offset is known once 0 .. k-1 are final.
        known = 0
        while known < n and st[known].start >= 0:
            if st[known].offset_known < 0:
                st[known].offset_known = t
            if st[known].final >= 0 and st[known].final <= t + dt:
                known += 1
            else:
                break
        # Writes: each lane writes its oldest unwritten segment, if its offset is known.
        heads = []
        for ln in range(tm.lanes):
            for k in lane_segs[ln]:
                if st[k].last_beat < 0:
                    if st[k].offset_known >= 0 and produced[k] > written[k]:
                        heads.append(k)
                    break
        wd = [min(tm.wr_rate, (produced[k] - written[k]) / dt) for k in heads]
        for k, a in zip(heads, _share(wd, tm.wr_rate)):
            written[k] += a * dt
        for k in range(n):
            if st[k].last_beat < 0 and st[k].search_end >= 0 and \
                    t + dt >= st[k].search_end + tm.delay and \
                    written[k] >= total[k] - 1e-6 and st[k].offset_known >= 0:
                st[k].last_beat = max(t + dt, st[k].search_end + tm.delay)
                st[k].done = st[k].last_beat + tm.wr_tail
        for ln in range(tm.lanes):
            held = sum(produced[k] - written[k] for k in lane_segs[ln])
            max_held[ln] = max(max_held[ln], held)
            lane_segs[ln] = [k for k in lane_segs[ln] if not (0 <= st[k].done <= t + dt)]
        t += dt
        if nxt >= n and all(s.done >= 0 for s in st):
            break
    else:
        raise RuntimeError(f"the job did not end in {limit} cycles")
    cycles = max(s.done for s in st) + tm.record
    rd = n_bytes + sum(s[2] for s in segs)
    return Result(cycles, n_bytes / cycles, st, max_held, rd)
