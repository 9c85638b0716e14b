"""Random compress jobs on four queues at once: random kinds and lengths (0 to 40000), formats,
levels, lanes and prime fields (every job is below twice the split minimum, so it runs whole
and its lanes and prime do not change its output; split jobs are tb_compress_split), unaligned
buffers, some with capacities below the stream; random memory latency, jitter, reordering and
backpressure on every AXI channel. Records per queue in order, outputs byte for byte."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from ampmodel.job import compress_bytes  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressRandom(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 4_000_000, "seed": 307, "rd_latency": 60, "rd_jitter": 40,
                "wr_latency": 30, "wr_jitter": 20, "reorder": True,
                "pause": {"aw": 0.2, "w": 0.2, "b": 0.2, "ar": 0.2, "r": 0.2}}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(4, self.cfg.num_queues)
        queues = [await d.setup_queue(q, 3, msi=bool(q % 2)) for q in range(nq)]
        cases = []
        budget = 250_000 if self.cfg.name == "server" else 120_000
        total = 0
        while total < budget:
            kind = rng.choice(sorted(casegen.KINDS))
            n = rng.choice((0, rng.randint(1, 64), rng.randint(65, 4096),
                            rng.randint(4097, 40000)))
            data = casegen.KINDS[kind](rng.getrandbits(32), n)
            fmt = rng.choice((Fmt.RAW, Fmt.ZLIB, Fmt.GZIP))
            level = rng.choice((Level.FAST, Level.DEFAULT))
            cap = None
            if rng.random() < 0.1:
                cap = rng.randint(0, len(compress_bytes(data, self.cfg, fmt, level)[0]))
            qs = rng.choice(queues)
            c = jobs.compress(qs, data, fmt, level, cap=cap, src_offset=rng.randrange(64),
                              dst_offset=rng.randrange(64), lanes=rng.choice((0, 1, 2, 4)),
                              prime=rng.choice((0, 4096, 32768)), name=f"r{len(cases)}/{kind}")
            c.queue = qs
            cases.append(c)
            total += n
        for k in range(0, len(cases), 6):
            batch = cases[k:k + 6]
            for qs in queues:
                mine = [c for c in batch if c.queue is qs]
                if mine:
                    await jobs.post(qs, mine)
            await d.wait_idle(queues, timeout_cycles=1_500_000)
        jobs.check_all(cases)
