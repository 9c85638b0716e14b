"""Timing model of the compression segment conveyor (a model of the design's timing, not of
its output; the output comes from ampmodel).

``simulate_blocks`` predicts the cycles from doorbell to completion record of one split
compress job from its segment list and each segment's blocks (source bytes, tokens, symbols
used, output bytes; blockrate.py makes them from the reference model), stepped in ``dt``
cycles: the lanes' reads on a shared read channel with prime forwarding, the token buffer's two
halves per lane, the table builder shared by the lanes (round robin, latency and sustained
rate), the encoders, the placement's holding buffers with provisional writes and compaction
read-back, and a shared write channel. The segment unit page ("Throughput and the segment
conveyor") describes it and its calibration.

Run ``python3 dv/model/timing/rate_rules.py`` for the calibration and the rated rules.
"""

from dataclasses import dataclass, field, replace
from typing import List, Optional, Sequence, Tuple

Segments = Sequence[Tuple[int, int, int]]  # (seg_start, seg_len, prime_len)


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


@dataclass(frozen=True)
class Design:
    """Rates and delays of the block-level model (``simulate_blocks``)."""

    lanes: int = 4
    search_rate: float = 8.0  # source bytes per cycle per lane
    prime_rate: float = 16.0  # prime bytes per cycle (read or from the prime buffer)
    rd_rate: float = 31.9  # read channel, B/cycle
    rd_port_cap: float = 32.0  # one read port, B/cycle
    rd_latency: int = 200
    first_start: int = 250
    gap: int = 0
    fwd_bytes: int = 8192  # last bytes of each later segment's prime kept on chip (0: none)
    table_lat_min: int = 400  # request to result, table of almost no symbols
    table_lat_full: int = 400  # request to result, all 316 symbols
    table_interval: int = 512  # builder occupancy per table (sustained rate)
    arb_oldest: bool = False  # builder serves the lowest segment first (else round robin)
    encode_rate: float = 8.0  # tokens per cycle
    encode_fixed: int = 40  # header and end of block, cycles per block
    halves: int = 2  # token-buffer halves (and table credits) per lane
    cut_through: bool = False  # huff = fixed: output as searched, no table
    cut_delay: int = 20
    wr_rate: float = 32.0
    wr_tail: int = 220
    record: int = 9
    hold_bytes: float = float("inf")  # holding buffer per lane
    provisional: bool = True  # writes past the holding buffer go to a provisional region
    max_inflight: int = 2
    fixed_lanes: bool = False
    dt: int = 2

    def at(self, **changes) -> "Design":
        return replace(self, **changes)


# Provisional writes start this many bytes below a full holding buffer (two beats).
HOLD_MARGIN = 64

# A block of a segment for the model: (source bytes, tokens, used symbols, output bytes).
Block = Tuple[int, int, int, float]


@dataclass
class BlockTimes:
    close: float = -1.0
    result: float = -1.0
    enc_start: float = -1.0
    enc_end: float = -1.0


@dataclass
class SegState:
    lane: int = -1
    start: float = -1.0
    data_at: float = 0.0
    primed: float = 0.0
    searched: float = 0.0
    search_end: float = -1.0
    final: float = -1.0
    offset_known: float = -1.0
    chan_open: float = -1.0
    last_beat: float = -1.0
    done: float = -1.0
    produced: float = 0.0
    pv: float = 0.0  # bytes written provisionally
    rb: float = 0.0  # provisional bytes read back
    written: float = 0.0  # bytes of the final stream written
    stall: float = 0.0  # search cycles lost waiting for a token-buffer half
    rd_mem: float = 0.0  # bytes this segment read from memory (prime and search)
    blocks: List[BlockTimes] = field(default_factory=list)


@dataclass
class BlockResult:
    cycles: float
    rate: float
    segs: List[SegState]
    max_held: List[float]
    rd_bytes: float
    fwd_bytes: float
    pv_bytes: float
    last_search_to_record: float
    tables: int


def simulate_blocks(segs: Segments, blocks: Sequence[Sequence[Block]], dm: Design,
                    src_len: Optional[int] = None, limit: int = 2_000_000) -> BlockResult:
    """Cycles from doorbell to record of a job split into ``segs`` whose segment ``k`` has the
    blocks ``blocks[k]`` (in order, covering its bytes).

    - Issue: segments in order, each to the lowest lane (with ``fixed_lanes`` segment ``k`` to
      lane ``k mod lanes``) whose search side is free and that has fewer than ``max_inflight``
      segments not done; ``lanes`` is the job's lane limit. A lane's first data comes
      ``rd_latency`` cycles after it takes its first segment, a later segment's ``gap`` cycles
      after the lane's previous search ends; the first segment starts at ``first_start``.
    - Reads: the read channel is shared max-min fair by the lanes that read; a priming lane
      asks ``prime_rate``, a searching lane ``search_rate``. Prime forwarding: the last
      ``min(prime_len[k+1], fwd_bytes)`` bytes of segment ``k`` are also the last bytes of
      segment ``k + 1``'s prime; they cross the read channel once, for whichever of the two
      lanes reaches them first, and the other takes them from the prime buffer at its own rate.
    - Token buffer: block ``j`` of a lane (its blocks in order over its segments) fills only
      after block ``j - 2``'s encode has ended; the search stalls meanwhile. The block's table
      request goes at its last searched byte (the credit rule then always holds).
    - Table builder, one for all lanes: round robin among the lanes with a request waiting
      (each lane's requests in order); a table starts when the builder is free, its result
      comes ``table_lat`` cycles later (by the symbols used, from ``table_lat_min`` to
      ``table_lat_full``) and the next table starts ``table_interval`` cycles after it (the next
      table may start before this result).
    - Encoder per lane: block ``j`` after its table and after block ``j - 1``'s encode, for
      ``encode_fixed + tokens / encode_rate`` cycles; its output bytes come out evenly over it.
      Cut-through (``huff = fixed``): output as searched, ``cut_delay`` cycles later.
    - Placement: a segment's size is final at its last encode end and, with provisional bytes,
      once they are read back. A lane's channel serves its segments in order; the next segment's
      output waits until the previous one's stream has ended. While the offset is unknown the
      output is held, up to ``hold_bytes``; past that it is written provisionally (write
      channel) or, without ``provisional``, the encoder waits. Once the offset is known the
      provisional bytes are read back (read channel) and written, then the held bytes.
    - Write channel shared max-min fair by every lane's final stream and provisional writes; a
      segment is done ``wr_tail`` after its last byte is written, the record ``record`` after
      the last done.
    """
    n = len(segs)
    dt = dm.dt
    n_bytes = src_len if src_len is not None else sum(s[1] for s in segs)
    st = [SegState(blocks=[BlockTimes() for _ in blocks[k]]) for k in range(n)]
    out_total = [sum(b[3] for b in blocks[k]) for k in range(n)]
    bl_end = []  # cumulative source bytes at each block's end
    for k in range(n):
        acc, ends = 0, []
        for b in blocks[k]:
            acc += b[0]
            ends.append(acc)
        if acc != segs[k][1]:
            raise ValueError(f"blocks of segment {k} cover {acc} of {segs[k][1]} bytes")
        bl_end.append(ends)
    # Forwarded range between segment k's tail and segment k+1's prime.
    fwd = [min(segs[k + 1][2], dm.fwd_bytes) if k + 1 < n else 0 for k in range(n)]
    fwd = [min(f, segs[k][1]) for k, f in enumerate(fwd)]
    lane_search = [-1] * dm.lanes
    lane_segs: List[List[int]] = [[] for _ in range(dm.lanes)]
    lane_blocks: List[List[Tuple[int, int]]] = [[] for _ in range(dm.lanes)]
    lane_used = [False] * dm.lanes
    lane_free_t = [0.0] * dm.lanes
    enc_pos = [0] * dm.lanes  # index into lane_blocks of the block being encoded
    enc_done_tok = [0.0] * dm.lanes
    max_held = [0.0] * dm.lanes
    cur_blk = [0] * n  # block being filled
    queue: List[Tuple[float, int, int]] = []  # (close time, seg, block)
    busy_until = 0.0
    rr_last = -1
    tables = 0
    nxt = 0
    t = 0.0
    last_search = 0.0

    def shared_ahead(k: int, prime: bool) -> Tuple[bool, float]:
        """Whether the next bytes of segment k's prime (or search) lie in a forwarded range
        that the other lane has already read, and how many such bytes are available."""
        if prime:
            f = fwd[k - 1] if k > 0 else 0
            lo = segs[k][2] - f
            own = st[k].primed - lo
            if f <= 0 or own < 0:
                return False, 0.0
            other = max(0.0, st[k - 1].searched - (segs[k - 1][1] - f))
        else:
            f = fwd[k]
            lo = segs[k][1] - f
            own = st[k].searched - lo
            if f <= 0 or own < 0:
                return False, 0.0
            other = max(0.0, st[k + 1].primed - (segs[k + 1][2] - f)) if st[k + 1].start >= 0 \
                else 0.0
        return (other > own + 1e-9), other - own

    while t < limit:
        # Issue.
        if t >= dm.first_start:
            for ln in range(dm.lanes):
                if nxt >= n:
                    break
                if dm.fixed_lanes and ln != nxt % dm.lanes:
                    continue
                if lane_search[ln] < 0 and len(lane_segs[ln]) < dm.max_inflight:
                    k = nxt
                    nxt += 1
                    st[k].lane = ln
                    st[k].start = t
                    st[k].data_at = max(t, lane_free_t[ln] + dm.gap) if lane_used[ln] \
                        else t + dm.rd_latency
                    lane_used[ln] = True
                    lane_search[ln] = k
                    lane_segs[ln].append(k)
                    lane_blocks[ln] += [(k, i) for i in range(len(blocks[k]))]
        # Search side: each active lane primes or searches (or stalls on a half).
        demand, who, free_adv = [], [], []
        for ln in range(dm.lanes):
            k = lane_search[ln]
            if k < 0 or st[k].data_at > t:
                continue
            s = st[k]
            if s.primed < segs[k][2]:
                ahead, avail = shared_ahead(k, True)
                if ahead:
                    free_adv.append((k, True, min(dm.prime_rate * dt, avail)))
                else:
                    demand.append(min(dm.prime_rate, dm.rd_port_cap))
                    who.append((k, True))
                continue
            # Searching: the block being filled needs its half.
            j = lane_blocks[ln].index((k, cur_blk[k]))
            if j >= dm.halves:
                k2, i2 = lane_blocks[ln][j - dm.halves]
                e = st[k2].blocks[i2].enc_end
                if e < 0 or e > t:
                    s.stall += dt
                    continue
            lim = bl_end[k][cur_blk[k]] - s.searched  # bytes left in this block
            ahead, avail = shared_ahead(k, False)
            if ahead:
                free_adv.append((k, False, min(dm.search_rate * dt, avail, lim)))
            else:
                demand.append(min(dm.search_rate, dm.rd_port_cap))
                who.append((k, False))
        # Compaction read-back asks the read channel too.
        for k in range(n):
            if st[k].offset_known >= 0 and st[k].rb < st[k].pv and st[k].chan_open >= 0:
                demand.append(dm.rd_port_cap)
                who.append((k, None))
        alloc = _share(demand, dm.rd_rate)
        adv = []
        for (k, prime), a in zip(who, alloc):
            if prime is None:
                amt = min(a * dt, st[k].pv - st[k].rb)
                st[k].rb += amt
                continue
            adv.append((k, prime, a * dt, True))
        adv += [(k, prime, amt, False) for k, prime, amt in free_adv]
        for k, prime, amt, from_mem in adv:
            s = st[k]
            if prime:
                amt = min(amt, segs[k][2] - s.primed)
                s.primed += amt
            else:
                amt = min(amt, bl_end[k][cur_blk[k]] - s.searched)
                s.searched += amt
            if from_mem:
                s.rd_mem += amt
            if not prime and s.searched >= bl_end[k][cur_blk[k]] - 1e-9:
                s.searched = float(bl_end[k][cur_blk[k]])
                s.blocks[cur_blk[k]].close = t + dt
                queue.append((t + dt, k, cur_blk[k]))
                cur_blk[k] += 1
                if cur_blk[k] >= len(blocks[k]):
                    s.search_end = t + dt
                    last_search = max(last_search, t + dt)
                    ln = s.lane
                    lane_search[ln] = -1
                    lane_free_t[ln] = t + dt
        # Table builder: round robin among the lanes with a closed block waiting.
        if not dm.cut_through:
            while queue and busy_until <= t + dt:
                ready = {}
                for c, k, i in queue:
                    ln = st[k].lane
                    if c <= t + dt and (ln not in ready or (c, k, i) < ready[ln]):
                        ready[ln] = (c, k, i)
                if not ready:
                    break
                if dm.arb_oldest:
                    ln = min(ready, key=lambda x: (ready[x][1], ready[x][2]))
                else:
                    ln = min(ready, key=lambda x: (x - rr_last - 1) % dm.lanes)
                rr_last = ln
                c, k, i = ready[ln]
                queue.remove((c, k, i))
                start = max(c, busy_until)
                used = blocks[k][i][2]
                lat = dm.table_lat_min + (dm.table_lat_full - dm.table_lat_min) * \
                    min(used, 316) / 316
                st[k].blocks[i].result = start + lat
                busy_until = start + dm.table_interval
                tables += 1
        else:
            for c, k, i in queue:
                st[k].blocks[i].result = c
            queue = []
        # Encoders, with the holding buffer's limit on what may be produced.
        for ln in range(dm.lanes):
            room = dt * dm.encode_rate
            while enc_pos[ln] < len(lane_blocks[ln]) and room > 0:
                k, i = lane_blocks[ln][enc_pos[ln]]
                s = st[k]
                b = s.blocks[i]
                if s.chan_open < 0:
                    break  # the channel still serves the lane's previous segment
                if dm.cut_through:
                    # Output follows the search, block by block.
                    if b.close < 0 or b.close + dm.cut_delay > t + dt:
                        frac_src = (s.searched - (bl_end[k][i] - blocks[k][i][0])) / \
                            max(1, blocks[k][i][0])
                        want = max(0.0, min(1.0, frac_src)) * blocks[k][i][3]
                        done_before = sum(blocks[k][x][3] for x in range(i))
                        s.produced = max(s.produced, done_before + want)
                        break
                    b.enc_start = b.close
                    b.enc_end = b.close + dm.cut_delay
                    s.produced = sum(blocks[k][x][3] for x in range(i + 1))
                    enc_pos[ln] += 1
                    if i == len(blocks[k]) - 1:
                        s.final = b.enc_end
                    continue
                if b.result < 0 or b.result > t + dt:
                    break
                if b.enc_start < 0:
                    b.enc_start = max(b.result, t)
                ntok = blocks[k][i][1] + dm.encode_fixed * dm.encode_rate
                held = s.produced - s.pv - max(0.0, s.written - s.pv)
                cap_out = float("inf")
                if s.offset_known < 0:
                    cap_out = max(0.0, dm.hold_bytes - held)
                step_tok = min(room, ntok - enc_done_tok[ln])
                per_tok = blocks[k][i][3] / ntok
                if per_tok > 0 and step_tok * per_tok > cap_out:
                    step_tok = cap_out / per_tok
                enc_done_tok[ln] += step_tok
                s.produced += step_tok * per_tok
                room -= step_tok
                if enc_done_tok[ln] >= ntok - 1e-6:
                    b.enc_end = t + dt - room / dm.encode_rate
                    enc_done_tok[ln] = 0.0
                    enc_pos[ln] += 1
                    if i == len(blocks[k]) - 1:
                        s.produced = out_total[k]
                        s.final = b.enc_end
                else:
                    break
        # Size final waits for the read-back of provisional bytes.
        # Offsets: segment k's offset is known once 0 .. k-1 are final.
        known = 0
        while known < n and st[known].start >= 0:
            if st[known].offset_known < 0:
                st[known].offset_known = t
            sk = st[known]
            if sk.final >= 0 and sk.final <= t + dt and sk.rb >= sk.pv - 1e-6:
                known += 1
            else:
                break
        # Channels: a lane's head segment opens once the previous one's stream has ended.
        for ln in range(dm.lanes):
            for k in lane_segs[ln]:
                if st[k].last_beat < 0:
                    if st[k].chan_open < 0:
                        st[k].chan_open = t
                    break
        # Writes: final streams (offset known) and provisional writes (offset unknown).
        wd, wk = [], []
        for ln in range(dm.lanes):
            for k in lane_segs[ln]:
                s = st[k]
                if s.last_beat >= 0 or s.chan_open < 0:
                    continue
                if s.offset_known >= 0:
                    avail = (s.rb - s.written) if s.written < s.pv else (s.produced - s.written)
                    if avail > 1e-9:
                        wd.append(min(dm.wr_rate, avail / dt))
                        wk.append((k, False))
                else:
                    held = s.produced - s.pv
                    if dm.provisional and held >= dm.hold_bytes - HOLD_MARGIN:
                        wd.append(min(dm.wr_rate, held / dt))
                        wk.append((k, True))
                break
        for (k, pv), a in zip(wk, _share(wd, dm.wr_rate)):
            if pv:
                st[k].pv += a * dt
            else:
                st[k].written += a * dt
        for ln in range(dm.lanes):
            held = 0.0
            for k in lane_segs[ln]:
                s = st[k]
                held += s.produced - s.pv - max(0.0, s.written - s.pv)
                if s.last_beat < 0 and s.final >= 0 and s.final <= t + dt and \
                        s.offset_known >= 0 and s.written >= out_total[k] + s.pv * 0 - 1e-6 \
                        and s.rb >= s.pv - 1e-6 and s.written >= s.pv - 1e-6:
                    s.last_beat = max(t + dt, s.final)
                    s.done = s.last_beat + dm.wr_tail
            max_held[ln] = max(max_held[ln], held)
            lane_segs[ln] = [k for k in lane_segs[ln] if not (0 <= st[k].done <= t + dt)]
        t += dt
        if nxt >= n and all(s.done >= 0 for s in st):
            break
    else:
        raise RuntimeError(f"the job did not end in {limit} cycles")
    cycles = max(s.done for s in st) + dm.record
    rd = sum(s.rd_mem for s in st)
    return BlockResult(cycles, n_bytes / cycles, st, max_held, rd, sum(fwd),
                       sum(s.pv for s in st), cycles - last_search, tables)
