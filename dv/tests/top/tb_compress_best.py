"""Random compress jobs at level best on two queues: every format with every huff mode (fixed,
dynamic, auto), lanes 0, 1, 2 and 4, primes 0, 1K, 4K and 32K, random kinds and lengths (0 to
20,000 bytes, and one split job of two segments, primed), unaligned buffers, some capacities
below the stream, a level fast and a level default job among them; random memory latency,
jitter, reordering and backpressure on every AXI channel. Then BEST_NICE and BEST_GOOD are
written (read back) with lengths of 3 to 6 (below SB = 2W), and a second set of jobs runs with them: the
scoreboard's prediction of those jobs is replaced by the model's with the written lengths before
their doorbell can complete them. Every record, the destination byte for byte and the inflate by
Python's zlib against the model (compression algorithm page, "Level best")."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level  # noqa: E402
from ampmodel.compress_best import BestLengths  # noqa: E402
from ampmodel.job import compress_bytes, expected_result  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import SEG_MIN, segment_count  # noqa: E402


class BestJobs:
    """Random level-best jobs of one test."""

    def __init__(self, test, jobs, queues, rng):
        self.t = test
        self.jobs = jobs
        self.queues = queues
        self.rng = rng
        self.n = 0

    def make(self, level, fmt, huff, n, lanes, prime, lengths, cap_short=False):
        rng = self.rng
        kind = rng.choice(sorted(casegen.KINDS))
        data = casegen.KINDS[kind](rng.getrandbits(32), n)
        cap = None  # room for the stream the scoreboard predicts (reset lengths)
        if cap_short or lengths is not None:
            full = compress_bytes(data, self.t.cfg, fmt, level, huff=huff, best=lengths)[0]
            cap = rng.randint(0, len(full)) if cap_short else len(full) + 1024
        qs = self.queues[self.n % len(self.queues)]
        c = self.jobs.compress(qs, data, fmt, level, huff=huff, cap=cap,
                               src_offset=rng.randrange(64), dst_offset=rng.randrange(64),
                               lanes=lanes, prime=prime,
                               name=f"best{self.n}/{kind}/{fmt.name}/{huff.name}/L{level}")
        c.queue = qs
        self.n += 1
        return c


@pyuvm.test()
class TbCompressBest(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 6_000_000, "seed": 431, "rd_latency": 60, "rd_jitter": 40,
                "wr_latency": 30, "wr_jitter": 20, "reorder": True,
                "pause": {"aw": 0.15, "w": 0.15, "b": 0.15, "ar": 0.15, "r": 0.15}}

    async def run_set(self, maker, cases, lengths):
        d = self.drv
        for qs in maker.queues:
            mine = [c for c in cases if c.queue is qs]
            if not mine:
                continue
            await self.jobs.post(qs, mine)
            if lengths is not None:
                # The scoreboard predicts with the reset lengths; the record of a job needs its
                # descriptor fetch, so it cannot arrive before this (no await since the post).
                for c in mine:
                    c.entry.expected = expected_result(c.desc, self.mem.read, self.cfg,
                                                       best=lengths)
        await d.wait_idle(maker.queues, timeout_cycles=3_000_000)

    async def body(self):
        d = self.drv
        cfg = self.cfg
        rng = random.Random(self.tbcfg.seed)
        self.jobs = JobFactory(self)
        await d.enable()
        queues = [await d.setup_queue(q, 4, msi=bool(q % 2))
                  for q in range(min(2, cfg.num_queues))]
        maker = BestJobs(self, self.jobs, queues, rng)
        limit = 20000 if cfg.name == "server" else 8000
        combos = [(f, h) for f in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)
                  for h in (Huff.FIXED, Huff.DYNAMIC, Huff.AUTO)]
        cases = []
        for k, (fmt, huff) in enumerate(combos):
            n = rng.choice((0, rng.randint(1, 64), rng.randint(65, 4096),
                            rng.randint(4097, limit)))
            cases.append(maker.make(Level.BEST, fmt, huff, n, (0, 1, 2, 4)[k % 4],
                                    rng.choice((0, 1024, 4096, 32768)), None,
                                    cap_short=k == 4))
        # A split job: two segments on two lanes, primed with 1K.
        n_split = 2 * SEG_MIN + 1024 + rng.randint(1, 3000)
        split = maker.make(Level.BEST, Fmt.GZIP, Huff.DYNAMIC, n_split, 2, 1024, None)
        assert segment_count(cfg, n_split, 2, 1024) == 2
        cases.append(split)
        cases.append(maker.make(Level.FAST, Fmt.ZLIB, Huff.DYNAMIC, 3000, 1, 0, None))
        cases.append(maker.make(Level.DEFAULT, Fmt.GZIP, Huff.AUTO, 3000, 1, 0, None))
        await self.run_set(maker, cases, None)
        self.jobs.check_all(cases)

        # Second set with NICE and GOOD below SB.
        sb = 2 * cfg.clane_bytes
        lengths = BestLengths(nice=rng.randint(3, min(6, sb - 1)),
                              good=rng.randint(3, min(6, sb - 1)))
        await self.reg.write_ok(regs.BEST_NICE, lengths.nice)
        await self.reg.write_ok(regs.BEST_GOOD, lengths.good)
        await self.reg.expect(regs.BEST_NICE, lengths.nice, what="BEST_NICE")
        await self.reg.expect(regs.BEST_GOOD, lengths.good, what="BEST_GOOD")
        self.log.info("second set with NICE %d, GOOD %d", lengths.nice, lengths.good)
        cases2 = []
        for k, (fmt, huff) in enumerate(combos[::2]):
            n = rng.randint(2000, limit)
            cases2.append(maker.make(Level.BEST, fmt, huff, n, (1, 0, 4, 2, 1)[k], 4096,
                                     lengths))
        # Fast and default ignore the lengths.
        cases2.append(maker.make(Level.DEFAULT, Fmt.RAW, Huff.DYNAMIC, 5000, 1, 0, None))
        await self.run_set(maker, cases2[:-1], lengths)
        await self.run_set(maker, cases2[-1:], None)
        self.jobs.check_all(cases2)
        # The lengths change the output of at least one job (else the set checks nothing new).
        differs = sum(1 for c in cases2[:-1]
                      if compress_bytes(c.data, cfg, c.desc.fmt, Level.BEST, huff=c.desc.huff,
                                        best=None)[0] != c.entry.expected.output)
        self.log.info("%d of %d jobs of the second set differ from the reset lengths' output",
                      differs, len(cases2) - 1)
        assert differs >= 1, "no job of the second set depends on NICE and GOOD"
