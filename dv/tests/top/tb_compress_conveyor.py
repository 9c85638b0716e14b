"""The segment conveyor at the top level: split jobs around every segment-count threshold of the
split rule, and errors, an abort and a capacity cut in the middle of a conveyor.

The split rule is the compression algorithm page's ("Segment split"); the thresholds and the
plans come from this project's own reading of it (``compress_split``: the count steps are found
by bisection over its segment count), and every job's segments in the reference model must
equal that reading (a test-side check of the model).

Round 0, thresholds. With one random prime (0, 4K, 8K or 32K: the thresholds depend on it),
for every length ``T`` at which the segment count of a requested count changes (lanes 2, and
the configuration's lane count through lanes 4 and auto; a threshold the counts share is
taken once, with their lanes fields in turn), a job of a random length just below ``T`` and
one just at or above it (within ``NEAR`` bytes); past ``BIG`` bytes, to keep the simulated
cycles down, one of the two at random, and for the last threshold (the largest count) the one
at or above it. Formats, levels, Huffman modes, data kinds and alignments vary; a few jobs at
a time on two queues. Checked: each job's record
against the model (scoreboard), its output byte for byte against the model and inflated by
Python's zlib, nothing written past it (guard bytes); among the jobs the model's segment counts
include 2, 4 (where the configuration reaches it) and the configuration's largest count.

Round 1, a read error in a middle segment. A job with the largest segment count ``n``, prime 4K;
its source returns SLVERR on 64 bytes in the middle of segment ``m`` (before the prime of
segment ``m + 1``, so no other segment reads them), ``m = NUM_CLANES``: the first segment a lane
takes after its first one, while the lanes after it take the segments after ``m``. Expected:
AXI_RD_ERR / AXI_SLVERR (the model predicts no byte counts for it). Construction check: when that burst's data returned,
a later segment of the job was running (reads of its prime or bytes issued; the segments a
match lane had taken by then, from ``FeedWatch``, are printed). A job after it on the
same queue completes byte for byte.

Round 2, an abort in a middle segment. The same kind of job alone on its own queue; ABORT is
written once segment ``m``'s command has been taken by a lane, its last byte has not, and a
later segment has been taken too. Expected: an ABORTED record; the queue's ABORT and ENABLE
clear; a job on another queue afterwards completes byte for byte.

Round 3, a capacity that ends the job in its third segment. A raw job with the largest segment
count (at least three), its ``dst_cap`` set from the model's segment outputs to the end of
segment 1 plus half of segment 2. Expected (model): OUTPUT_OVERFLOW / OUTPUT_FULL with
``bytes_produced = dst_cap``, nothing written at or past ``dst + dst_cap``; a job after it on the
same queue completes byte for byte.

Round 4, forwarded primes and the lane limit (segment unit page, "Throughput and the segment
conveyor"). One job at a time on one queue, so that the lanes' segments and the source reads
belong to it: for each prime of 0, 1, 8K and 32K (clamped to the window), split jobs with
lanes = 4 (where the configuration has four lanes) and lanes = 2, and one lanes = 1 job; the
Huffman mode and format vary. Checked for each: the record and the output byte for byte
against the model and inflated by zlib; the model's segments equal this project's reading of
the split; the bytes read from the job's source equal ``N`` plus the prime parts that are not
forwarded (the last ``min(prime_len, 8192)`` bytes of each later segment's prime are read once),
within one AXI beat per read-range end (``compress_fwd``); the job never holds more lanes at
once than its ``lanes`` (from the match lanes' segment commands and final byte beats). The
forwarding check fails on a design without prime forwarding (every later segment re-reads its
whole prime), the lane check on a scheduler that gives a job every free lane; both are checked
for every job after the others and reported together at the end of the round.

Round 5, an AXI read error inside a forwarded range: a job with prime 8K (4K on bring-up) and at
least three segments; SLVERR on 64 bytes in the middle of the forwarded part of segment ``m +
1``'s prime (the last bytes of segment ``m``, read once for both lanes). Expected: AXI_RD_ERR /
AXI_SLVERR; a job after it on the same queue completes byte for byte.

Round 6, an abort inside a forwarded range: the same kind of job alone on its queue; ABORT is
written once segment ``m``'s lane has taken more than all but the last ``min(p, 8192)`` bytes of
its segment (its search is in the forwarded range) and not its final beat. Expected: an ABORTED
record, the queue's ABORT and ENABLE clear, a job on another queue afterwards byte for byte.
"""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvq_queues import QCTRL_ABORT, now_ps, write_qctrl  # noqa: E402
from ampmodel.codes import Err, Fmt, Huff, Level, Status  # noqa: E402
from ampmodel.completion import is_aborted  # noqa: E402
from compress_feed_watch import FeedWatch  # noqa: E402
from compress_jobs import JobFactory, model_result  # noqa: E402
from compress_fwd import (edge_slack, expected_reads, forwarded, job_feeds,  # noqa: E402
                         max_lanes_at_once, source_reads)
from compress_split import count_steps, seg_max, segment_count, split  # noqa: E402

NEAR = 256  # bytes around a threshold
BIG = 6 * 32768  # thresholds up to this length get a job on each side
PER_POST = 3  # jobs posted at a time per queue in round 0
PRIMES = (0, 4096, 8192, 32768)
KINDS = ("text_binary", "text", "binary", "mixed", "runs", "incompressible")
HUFFS = (Huff.FIXED, Huff.DYNAMIC, Huff.AUTO)
FMTS = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)
ERR_PRIME = 4096
CAP_PRIME = 4096


def middle(cfg, n: int) -> int:
    """The middle segment the error and the abort hit: the first of the second round of lanes
    (segment NUM_CLANES, which a lane takes after its first segment) when a later one follows,
    so that the segments after it are running on the other lanes; else n // 2 - 1 (at least 1)."""
    if n >= cfg.num_clanes + 2:
        return cfg.num_clanes
    return max(1, n // 2 - 1)


def lanes_values(cfg):
    """lanes fields giving every distinct requested count of at least 2: (r, [lanes...])."""
    out = {}
    for lanes in (2, 4, 0):
        r = cfg.num_clanes if lanes == 0 else min(lanes, cfg.num_clanes)
        if r >= 2:
            out.setdefault(r, []).append(lanes)
    return sorted(out.items())


def max_count_len(cfg, rng, prime) -> int:
    """A random length that gets the configuration's largest segment count with lanes = 0."""
    n = seg_max(cfg)
    steps = [s for s in count_steps(cfg, 0, prime) if s[2] == n]
    assert steps, f"test construction: no length gives {n} segments"
    return steps[0][0] + rng.randint(0, NEAR)


@pyuvm.test()
class TbCompressConveyor(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_500_000, "seed": 421, "rd_latency": 40, "rd_jitter": 20,
                "wr_latency": 40, "wr_jitter": 20, "reorder": True}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        self.jobs = JobFactory(self)
        self.rng = random.Random(self.tbcfg.seed)
        self.watch = FeedWatch(self.env.dut, cfg.num_clanes)
        await d.enable()
        self.queues = [await d.setup_queue(q, 3, msi=bool(q % 2)) for q in range(3)]
        await self.round_thresholds()
        await self.round_read_error()
        await self.round_abort()
        await self.round_capacity()
        await self.round_forwarding()
        await self.round_fwd_read_error()
        await self.round_fwd_abort()

    def job(self, qs, n, lanes, prime, k, name, **kw):
        rng = self.rng
        kind = KINDS[k % len(KINDS)]
        data = casegen.KINDS[kind](rng.getrandbits(32), n)
        kw.setdefault("fmt", FMTS[k % 3])
        kw.setdefault("huff", HUFFS[(k // 3) % 3])
        c = self.jobs.compress(qs, data, kw.pop("fmt"), (Level.FAST, Level.DEFAULT)[k % 2],
                               lanes=lanes, prime=prime, src_offset=rng.randrange(64),
                               dst_offset=rng.randrange(64), name=f"{name}/{kind}{n}", **kw)
        c.plan = split(self.cfg, n, lanes, prime)
        return c

    def check_plan(self, c):
        segs = [tuple(s) for s in c.entry.expected.detail.segments]
        assert segs == c.plan, f"{c.name}: model segments {segs}, split rule {c.plan}"

    async def round_thresholds(self):
        cfg = self.cfg
        rng = self.rng
        prime = PRIMES[rng.randrange(len(PRIMES))]
        # Thresholds of every requested count, each once (the counts share their rows), with the
        # lanes fields that reach it.
        steps = {}
        for r, lanes_list in lanes_values(cfg):
            for step in count_steps(cfg, lanes_list[0], prime):
                steps.setdefault(step, []).extend(lanes_list)
        cases = []
        k = 0
        for i, ((t, n_below, n_at), lanes_list) in enumerate(sorted(steps.items())):
            # Both sides of each threshold up to BIG bytes; one side of a larger one (the last,
            # which reaches the largest count, at or above it).
            if t <= BIG:
                sides = (True, False)
            elif i == len(steps) - 1:
                sides = (False,)
            else:
                sides = (bool(rng.getrandbits(1)),)
            for below in sides:
                n = t - rng.randint(1, NEAR) if below else t + rng.randint(0, NEAR - 1)
                lanes = lanes_list[k % len(lanes_list)]
                c = self.job(self.queues[k % 2], n, lanes, prime, k,
                             f"T{t}/{'below' if below else 'at'}/lanes{lanes}/prime{prime}")
                want = n_below if below else n_at
                assert len(c.plan) == want, (f"test construction: {c.name} has "
                                             f"{len(c.plan)} segments, expected {want}")
                c.queue = self.queues[k % 2]
                cases.append(c)
                k += 1
        counts = sorted({len(c.plan) for c in cases})
        want = sorted({x for x in (2, 4, seg_max(cfg)) if x <= seg_max(cfg)})
        assert set(want) <= set(counts), (f"test construction: segment counts {counts} of the "
                                          f"threshold jobs miss one of {want}")
        for i in range(0, len(cases), 2 * PER_POST):
            group = cases[i:i + 2 * PER_POST]
            for qs in self.queues[:2]:
                mine = [c for c in group if c.queue is qs]
                if mine:
                    await self.jobs.post(qs, mine)
            for c in group:
                self.check_plan(c)
            await self.drv.wait_idle(self.queues[:2], timeout_cycles=600_000)
        self.jobs.check_all(cases)
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
            print(f"[{cfg.name}] {c.name}: {len(c.plan)} segments {c.plan}, "
                  f"{c.entry.record.bytes_produced} bytes out", flush=True)

    async def round_read_error(self):
        cfg = self.cfg
        qs = self.queues[0]
        n_len = max_count_len(cfg, self.rng, ERR_PRIME)
        bad = self.job(qs, n_len, 0, ERR_PRIME, 0, "read error", huff=Huff.FIXED,
                       fmt=Fmt.ZLIB)
        n = len(bad.plan)
        m = middle(cfg, n)
        assert m < n - 1, f"test construction: {n} segments leave no segment after {m}"
        start, length, _ = bad.plan[m]
        off = start + min(length // 2, length - ERR_PRIME - 1024)
        at = bad.src + off
        self.mem.err_map.add(at, 64, regs.SLVERR, read=True, write=False)
        after = self.job(qs, 9000, 1, 0, 1, "after read error")
        t0 = now_ps()
        await self.jobs.post(qs, [bad])
        self.check_plan(bad)
        self.jobs.expect_axi_error(bad, Status.AXI_RD_ERR, Err.AXI_SLVERR)
        await self.jobs.post(qs, [after])
        await self.drv.wait_idle([qs], timeout_cycles=400_000)
        self.mem.err_map.clear()
        self.jobs.check_all([after])
        rec = bad.entry.record
        assert (rec.status, rec.err) == (Status.AXI_RD_ERR, Err.AXI_SLVERR), (
            f"{bad.name}: status {rec.status}, err {rec.err}")
        assert after.entry.record.status == Status.OK
        hit = [b for b in self.mem.reads_in(at, at + 64, since_ps=t0) if b.t_data is not None]
        assert hit, "test construction: the erroneous source bytes were never read"
        t_err = min(b.t_data for b in hit)
        # Later segments run: their reads (prime or own bytes) were issued before the error
        # returned, and those taken by a match lane are listed too.
        nxt_start, _, nxt_prime = bad.plan[m + 1]
        lo = bad.src + nxt_start - nxt_prime
        later_rd = [b for b in self.mem.reads_in(lo, bad.src + n_len, since_ps=t0)
                    if b.t_addr <= t_err]
        later = [f.seg_start for f in self.watch.since(t0)
                 if f.seg_start > start and f.t_cmd <= t_err]
        print(f"[{cfg.name}] read error at job offset {off} in segment {m} of {n}: status "
              f"{rec.status:#x} err {rec.err:#x}; {len(later_rd)} read bursts of later "
              f"segments issued before the error returned; later segments taken by a match "
              f"lane by then: {later}", flush=True)
        assert later_rd, (f"test construction: no read of a segment after segment {m} was "
                          f"issued when the read error returned")

    async def round_abort(self):
        cfg = self.cfg
        d = self.drv
        qa = self.queues[2]
        qb = self.queues[0]
        n_len = max_count_len(cfg, self.rng, ERR_PRIME)
        job = self.job(qa, n_len, 0, ERR_PRIME, 2, "abort", huff=Huff.DYNAMIC)
        n = len(job.plan)
        m = middle(cfg, n)
        assert m < n - 1, f"test construction: {n} segments leave no segment after {m}"
        start_m = job.plan[m][0]
        t0 = now_ps()
        await self.jobs.post(qa, [job])
        self.sb.allow_abort([job.entry])
        self.check_plan(job)

        def in_middle():
            segs = self.watch.since(t0)
            mid = [f for f in segs if f.seg_start == start_m]
            return (bool(mid) and mid[0].t_last is None
                    and any(f.seg_start > start_m for f in segs))

        await d.wait_until(in_middle, 300_000, f"segment {m} of the abort job running with a "
                           f"later one taken", poll_cycles=4)
        t_abort = await write_qctrl(self.reg, qa, abort=True)
        t_end = now_ps() + 200_000 * self.clocks.core_period_ps
        while True:
            v = await self.reg.read_ok(regs.qreg(qa.q, regs.QCTRL))
            if not v & QCTRL_ABORT:
                break
            assert now_ps() < t_end, f"QCTRL {v:#x}: ABORT still 1 after 200,000 cycles"
            d.fail_check()
            await self.clocks.core_wait(50)
        assert not v & regs.QCTRL_ENABLE, f"QCTRL {v:#x}: ENABLE still 1 after the abort"
        await d.wait_until(lambda: job.entry.record is not None, 20_000,
                           "the aborted job's record")
        rec = job.entry.record
        assert is_aborted(rec), f"{job.name}: record status {rec.status}, err {rec.err}"
        qa.enable = True
        await write_qctrl(self.reg, qa)
        after = self.job(qb, 7000, 1, 0, 3, "after abort")
        await self.jobs.post(qb, [after])
        await d.wait_idle([qa, qb], timeout_cycles=200_000)
        self.jobs.check_all([after])
        assert after.entry.record.status == Status.OK
        print(f"[{cfg.name}] abort in segment {m} of {n} at "
              f"{self.clocks.core_cycles(t_abort - t0):.0f} cycles after the post: record "
              f"ABORTED", flush=True)

    async def round_capacity(self):
        cfg = self.cfg
        qs = self.queues[1]
        n_len = max_count_len(cfg, self.rng, CAP_PRIME)
        data = casegen.text_binary(self.rng.getrandbits(32), n_len)
        full = model_result(cfg, data, Fmt.RAW, Level.FAST, Huff.DYNAMIC, lanes=0,
                            prime=CAP_PRIME)
        streams = full.detail.seg_streams
        assert len(streams) >= 3, (f"test construction: {len(streams)} segments, the capacity "
                                   f"needs a third")
        cap = len(streams[0]) + len(streams[1]) + len(streams[2]) // 2
        c = self.jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=Huff.DYNAMIC, lanes=0,
                               prime=CAP_PRIME, cap=cap, name=f"capacity {cap} of {n_len}")
        c.plan = split(cfg, n_len, 0, CAP_PRIME)
        after = self.job(qs, 5000, 1, 0, 4, "after capacity")
        await self.jobs.post(qs, [c, after])
        self.check_plan(c)
        e = c.entry
        assert (e.expected.status, e.expected.err) == (Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL), (
            f"model: {e.expected.status}")
        await self.drv.wait_idle([qs], timeout_cycles=400_000)
        self.jobs.check_all([c, after])
        assert e.record.status == Status.OUTPUT_OVERFLOW, f"status {e.record.status}"
        assert e.record.bytes_produced == cap
        assert after.entry.record.status == Status.OK
        print(f"[{cfg.name}] capacity {cap} bytes: segment outputs "
              f"{[len(s) for s in streams]}, record OUTPUT_OVERFLOW with {cap} bytes",
              flush=True)
        assert segment_count(cfg, n_len, 0, CAP_PRIME) == len(streams)

    def fwd_len(self, lanes: int, prime: int, n_want: int) -> int:
        """A random length just at or above the threshold that gives ``n_want`` segments."""
        steps = [st for st in count_steps(self.cfg, lanes, prime) if st[2] == n_want]
        assert steps, f"test construction: no length gives {n_want} segments (lanes {lanes})"
        return steps[0][0] + self.rng.randint(0, 4 * NEAR)

    def fwd_cases(self):
        cfg = self.cfg
        out = []
        k = 0
        lanes_list = [4, 2] if cfg.num_clanes >= 4 else [2]
        for prime in (0, 1, 8192, 32768):
            for lanes in lanes_list:
                # Four segments where the configuration reaches it in one of the jobs, else two
                # (the bring-up jobs stay short).
                n_want = 4 if (cfg.num_clanes >= 4 or prime == 8192) else 2
                out.append((self.fwd_len(lanes, prime, n_want), lanes, prime, k))
                k += 1
        out.append((40000 + self.rng.randrange(4096), 1, 8192, k))
        return out

    async def round_forwarding(self):
        cfg = self.cfg
        qs = self.queues[1]
        beat = cfg.axi_data_bytes
        fwd_fail = []
        lane_fail = []
        for n_len, lanes, prime, k in self.fwd_cases():
            c = self.job(qs, n_len, lanes, prime, k, f"forwarding/lanes{lanes}/prime{prime}",
                         huff=HUFFS[k % 3], fmt=FMTS[(k + 1) % 3])
            t0 = now_ps()
            await self.jobs.post(qs, [c])
            self.check_plan(c)
            await self.drv.wait_idle([qs], timeout_cycles=600_000)
            t1 = now_ps()
            self.jobs.check_all([c])
            rec = c.entry.record
            assert rec.status == Status.OK, f"{c.name}: {rec.status}"
            segs = c.plan
            r = min(lanes or cfg.num_clanes, cfg.num_clanes)
            feeds = job_feeds(self.watch, segs, t0, t1)
            assert len(feeds) == len(segs), (f"{c.name}: {len(feeds)} of its {len(segs)} "
                                            f"segments seen on the match lanes")
            held = max_lanes_at_once(feeds)
            lanes_used = sorted({f.lane for f in feeds})
            got, again = source_reads(self.mem, c.src, c.src + n_len, t0, t1)
            want = expected_reads(n_len, segs)
            slack = edge_slack(segs, beat)
            print(f"[{cfg.name}] {c.name}: {len(segs)} segments {segs}; lanes used "
                  f"{lanes_used}, at most {held} at once (limit {r}); source bytes read {got} "
                  f"(read more than once {again}), expected {want} with {forwarded(segs)} "
                  f"forwarded (slack {slack})", flush=True)
            assert got >= n_len, f"{c.name}: {got} source bytes read, fewer than {n_len}"
            if held > r:
                lane_fail.append(f"{c.name}: {held} lanes at once, lanes = {lanes} allows {r}")
            if abs(got - want) > slack:
                fwd_fail.append(f"{c.name}: {got} source bytes read, expected {want} +- {slack}")
        for f in lane_fail + fwd_fail:
            self.log.error("%s", f)
        assert not lane_fail, (f"lane limit: {len(lane_fail)} job(s) held more lanes than their "
                               f"lanes field; first: {lane_fail[0]}")
        assert not fwd_fail, (f"prime forwarding: {len(fwd_fail)} job(s) read other than the "
                              f"specified bytes; first: {fwd_fail[0]}")

    def fwd_job(self, qs, k, name, huff):
        cfg = self.cfg
        prime = min(8192, cfg.cwin_bytes)
        lanes = 0
        n_len = self.fwd_len(lanes, prime, 4 if cfg.num_clanes >= 4 else 3)
        c = self.job(qs, n_len, lanes, prime, k, name, huff=huff, fmt=Fmt.ZLIB)
        n = len(c.plan)
        assert n >= 3, f"test construction: {n} segments"
        return c, prime, 1

    async def round_fwd_read_error(self):
        cfg = self.cfg
        qs = self.queues[0]
        bad, prime, m = self.fwd_job(qs, 5, "read error in a forwarded range", Huff.DYNAMIC)
        nxt_start = bad.plan[m + 1][0]
        f = min(prime, 8192)
        off = nxt_start - f + f // 2
        at = bad.src + off
        self.mem.err_map.add(at, 64, regs.SLVERR, read=True, write=False)
        after = self.job(qs, 9000, 1, 0, 6, "after forwarded read error")
        t0 = now_ps()
        await self.jobs.post(qs, [bad])
        self.check_plan(bad)
        self.jobs.expect_axi_error(bad, Status.AXI_RD_ERR, Err.AXI_SLVERR)
        await self.jobs.post(qs, [after])
        await self.drv.wait_idle([qs], timeout_cycles=400_000)
        self.mem.err_map.clear()
        self.jobs.check_all([after])
        rec = bad.entry.record
        assert (rec.status, rec.err) == (Status.AXI_RD_ERR, Err.AXI_SLVERR), (
            f"{bad.name}: status {rec.status}, err {rec.err}")
        assert after.entry.record.status == Status.OK
        hit = [b for b in self.mem.reads_in(at, at + 64, since_ps=t0) if b.t_data is not None]
        assert hit, "test construction: the erroneous source bytes were never read"
        print(f"[{cfg.name}] read error at job offset {off}, inside the forwarded part of "
              f"segment {m + 1}'s prime (segments {bad.plan}): record AXI_RD_ERR, served "
              f"{len(hit)} time(s)", flush=True)

    async def round_fwd_abort(self):
        cfg = self.cfg
        d = self.drv
        qa = self.queues[2]
        qb = self.queues[0]
        job, prime, m = self.fwd_job(qa, 7, "abort in a forwarded range", Huff.AUTO)
        start_m, len_m, prime_m = job.plan[m]
        f = min(job.plan[m + 1][2], 8192)
        t0 = now_ps()
        await self.jobs.post(qa, [job])
        self.sb.allow_abort([job.entry])
        self.check_plan(job)

        def in_range():
            mid = [x for x in self.watch.since(t0) if x.seg_start == start_m]
            return (bool(mid) and mid[0].t_last is None
                    and mid[0].nbytes > prime_m + len_m - f)

        await d.wait_until(in_range, 400_000, f"segment {m}'s search in its last {f} bytes",
                           poll_cycles=2)
        t_abort = await write_qctrl(self.reg, qa, abort=True)
        t_end = now_ps() + 200_000 * self.clocks.core_period_ps
        while True:
            v = await self.reg.read_ok(regs.qreg(qa.q, regs.QCTRL))
            if not v & QCTRL_ABORT:
                break
            assert now_ps() < t_end, f"QCTRL {v:#x}: ABORT still 1 after 200,000 cycles"
            d.fail_check()
            await self.clocks.core_wait(50)
        assert not v & regs.QCTRL_ENABLE, f"QCTRL {v:#x}: ENABLE still 1 after the abort"
        await d.wait_until(lambda: job.entry.record is not None, 20_000,
                           "the aborted job's record")
        rec = job.entry.record
        assert is_aborted(rec), f"{job.name}: record status {rec.status}, err {rec.err}"
        qa.enable = True
        await write_qctrl(self.reg, qa)
        after = self.job(qb, 7000, 1, 0, 8, "after forwarded abort")
        await self.jobs.post(qb, [after])
        await d.wait_idle([qa, qb], timeout_cycles=200_000)
        self.jobs.check_all([after])
        assert after.entry.record.status == Status.OK
        print(f"[{cfg.name}] abort in the forwarded range of segment {m} at "
              f"{self.clocks.core_cycles(t_abort - t0):.0f} cycles after the post: record "
              f"ABORTED", flush=True)
