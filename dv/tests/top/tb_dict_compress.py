"""Compress jobs with a preset dictionary D (formats page, "Preset dictionaries"): random D
(1 to 32768 bytes, any alignment) and sources that reuse D's bytes, raw and zlib, every level
and huff mode, lanes 1, 2 and 4 on jobs that run whole, split jobs (lanes 2, 4 and auto with
primes 4K, 8K and 32K: segment 0 primed with all of D, the later segments with the source
before them), the match of length 258 at the window's distance into D, an empty source, and
plain jobs on the same queues.

The split rule puts every later segment at ``seg_start >= SEG_MIN = 32768 >= prime``, so no
later segment's prime reaches into D at the top level; the model's self-test covers that rule
on an explicit segment list.

Checks: each record against the reference model (scoreboard; the model reads D at
``dict_addr``), the destination byte for byte against the model's stream (zlib header with
FDICT and DICTID) with nothing written past it, and Python's zlib inflating every output with
``zdict=D`` to its source.
"""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
import dict_cases as dc  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import segment_count  # noqa: E402
from dict_jobs import DictJobs  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402

LEVELS = (Level.FAST, Level.DEFAULT, Level.BEST)
HUFFS = (Huff.FIXED, Huff.DYNAMIC, Huff.AUTO)


@pyuvm.test()
class TbDictCompress(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 701, "rd_latency": 40, "rd_jitter": 10,
                "wr_latency": 20, "reorder": True}

    async def body(self):
        drv = self.drv
        jobs = JobFactory(self)
        dj = DictJobs(jobs)
        rng = random.Random(self.tbcfg.seed)
        cfg = self.cfg
        await drv.enable()
        qa = await drv.setup_queue(2, 5, msi=True)
        qb = await drv.setup_queue(cfg.num_queues - 1, 4, msi=True)
        whole = []
        # Jobs that run whole: every level and huff mode, both formats, lanes 1/2/4.
        dlens = [1, 3, 100, 1000, 4095, 4096, 4097, 12345, 32767, 32768]
        sizes = [0, 1, 40, 700, 3000, 9000, 20000]
        for i in range(18):
            dlen = dlens[i % len(dlens)]
            kind = ("text", "binary", "runs")[i % 3]
            d = dc.dictionary(1000 + i, dlen, kind)
            n = sizes[i % len(sizes)]
            src = dc.source_from(2000 + i, d, n, reuse=rng.choice([0.2, 0.6, 0.9]))
            fmt = (Fmt.RAW, Fmt.ZLIB)[i % 2]
            level = LEVELS[i % 3]
            huff = HUFFS[(i // 3) % 3]
            lanes = (1, 2, 4)[(i // 2) % 3]
            qs = qa if i % 3 else qb
            whole.append((qs, dj.compress(
                qs, src, d, fmt, dict_offset=(7 * i) % 64, level=level, huff=huff,
                lanes=lanes, src_offset=(3 * i) % 64, dst_offset=(5 * i) % 64,
                name=f"d{dlen}/{kind}/n{n}/{fmt.name}/L{int(level)}/H{int(huff)}/l{lanes}")))
            if i % 4 == 3:  # a plain job between them
                p = casegen.text(3000 + i, 2000 + 100 * i)
                whole.append((qs, dj.compress(qs, p, None, Fmt.ZLIB, level=Level.DEFAULT,
                                              huff=Huff.DYNAMIC, name=f"plain{i}")))
        # The match of length 258 at the window's distance into D.
        d, src = dc.unique_head(77, cfg.cwin_bytes, cfg)
        far = dj.compress(qa, src, d, Fmt.ZLIB, dict_offset=33, lanes=1, name="window_distance")
        whole.append((qa, far))
        await self.run_batches(jobs, dj, whole)
        first = far.entry.expected.tokens[0][0]
        assert first == ("M", 258, cfg.cwin_bytes), f"test construction: first token {first}"
        # Split jobs: segment 0 primed with D.
        split = []
        for k, (lanes, prime, n) in enumerate(((2, 4096, 90000), (4, 32768, 140000),
                                               (0, 8192, 110000))):
            d = dc.dictionary(4000 + k, (32768, 5000, 20000)[k], "text")
            src = dc.source_from(5000 + k, d, n, reuse=0.4)
            fmt = (Fmt.ZLIB, Fmt.RAW, Fmt.ZLIB)[k]
            c = dj.compress(qa, src, d, fmt, dict_offset=11 * k, level=LEVELS[k],
                            huff=HUFFS[(k + 1) % 3], lanes=lanes, prime=prime,
                            src_offset=k, name=f"split/l{lanes}/p{prime}/n{n}")
            split.append((qa, c))
            assert segment_count(cfg, n, lanes, prime) > 1 or cfg.num_clanes == 1
        split.append((qb, dj.compress(qb, casegen.text(6000, 70000), None, Fmt.RAW, lanes=2,
                                      prime=4096, name="plain_split")))
        await self.run_batches(jobs, dj, split)
        segs = [len(c.entry.expected.detail.segments) for _, c in split]
        self.log.info("split jobs with D: segments %s", segs)
        assert max(segs) > 1, "test construction: no split job"

    async def run_batches(self, jobs, dj, pairs, batch=6):
        for k in range(0, len(pairs), batch):
            part = pairs[k:k + batch]
            for qs in {id(q): q for q, _ in part}.values():
                await jobs.post(qs, [c for q, c in part if q is qs])
            await self.drv.wait_idle(None, timeout_cycles=wait_cycles([c for _, c in part]))
        dj.check_all([c for _, c in pairs])
