"""Every compression lane busy at once with a different job: 2 * NUM_CLANES compress jobs of
different data kinds, lengths (9 to 24 KiB), formats and levels, posted with one doorbell per
queue on up to four queues, on memory with latency jitter and read reordering.

Checks: each record against the reference model in per-queue order, the destination bytes equal
the model's stream byte for byte with nothing written past it, Python's zlib inflates every
output, and the host memory saw the source reads of NUM_CLANES jobs in progress at one time (a
job's source is read only by the lane that runs it, so that many overlapping read intervals mean
that every lane was busy) and never of more jobs than the scheduler's 2 * NUM_CLANES job slots
(segment unit page: a lane holds two jobs' segments at once, and its feeder reads the next
one's source while the previous one's last reads return)."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

KINDS = ("text", "binary", "runs", "incompressible", "mixed", "overlaps")


def max_overlap(intervals):
    """Largest number of the closed intervals (start, end) that share a point."""
    events = sorted([(a, 0) for a, _ in intervals] + [(b, 1) for _, b in intervals])
    cur = best = 0
    for _, kind in events:
        cur += 1 if kind == 0 else -1
        best = max(best, cur)
    return best


@pyuvm.test()
class TbCompressLanes(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 314, "rd_latency": 60, "rd_jitter": 30,
                "wr_latency": 30, "wr_jitter": 20, "reorder": True}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(4, cfg.num_queues)
        queues = [await d.setup_queue(q, 4, msi=bool(q % 2)) for q in range(nq)]
        cases = []
        for i in range(2 * cfg.num_clanes):
            kind = KINDS[i % len(KINDS)]
            n = rng.randint(9 * 1024, 24 * 1024)
            data = casegen.KINDS[kind](rng.getrandbits(32), n)
            c = jobs.compress(queues[i % nq], data, (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3],
                              (Level.FAST, Level.DEFAULT)[(i // 2) % 2], lanes=1,
                              src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                              name=f"lane_job{i}/{kind}")
            c.queue = queues[i % nq]
            cases.append(c)
        for qs in queues:
            mine = [c for c in cases if c.queue is qs]
            await jobs.post(qs, mine)
        await d.wait_idle(queues, timeout_cycles=600_000)
        jobs.check_all(cases)
        intervals = []
        for c in cases:
            rd = self.mem.reads_in(c.src, c.src + len(c.data))
            assert rd, f"{c.name}: no source read seen"
            intervals.append((min(b.t_addr for b in rd), max(b.t_data for b in rd)))
        busy = max_overlap(intervals)
        print(f"[{cfg.name}] {len(cases)} jobs, at most {busy} reading their sources at once "
              f"({cfg.num_clanes} lanes)", flush=True)
        assert cfg.num_clanes <= busy <= 2 * cfg.num_clanes, (
            f"at most {busy} jobs read their sources at one time; expected every one of the "
            f"{cfg.num_clanes} lanes and at most the {2 * cfg.num_clanes} job slots")
