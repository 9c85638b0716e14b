"""Overlapping matches at every distance from 1 to 15 (requirements, corner cases): for each
period d, a pattern of d bytes repeated past 258 bytes (so the run also gives matches longer
than the distance, up to 258), started twice at every offset of a lane window after a random
prefix (which hash bank winner a window reads, and so the distance, depends on that offset), the
levels alternating, in every format. A distance below the window width shows only when the
pattern's first position is the last of a window and wins its hash bank, so for that offset the
random prefix is drawn again (at most MAX_DRAWS times) until the model has a match at distance
d. Over the jobs of each period the model's tokens must hold
a match at distance d and one longer than d (else the generator is wrong); the design's output
must equal the model's stream byte for byte and Python's zlib must inflate it."""

import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from ampmodel.compress import tokenize  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

MAX_PERIOD = 15
REPEAT_BYTES = 600
MAX_DRAWS = 50


def periodic(rng: random.Random, period: int, prefix: int) -> bytes:
    """Random prefix, a period-``period`` pattern over REPEAT_BYTES bytes, a random tail."""
    pat = bytes(rng.randint(1, 255) for _ in range(period))
    body = (pat * (REPEAT_BYTES // period + 1))[:REPEAT_BYTES]
    return rng.randbytes(prefix) + body + rng.randbytes(rng.randint(1, 20))


@pyuvm.test()
class TbCompressOverlap(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 313, "rd_latency": 25, "wr_latency": 15}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        W = self.cfg.clane_bytes
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        qs = await d.setup_queue(1, 5, msi=False)
        cases = []
        for period in range(1, MAX_PERIOD + 1):
            for prefix in range(2 * W):
                level = (Level.FAST, Level.DEFAULT)[(period + prefix) % 2]
                data = periodic(rng, period, prefix)
                for _ in range(MAX_DRAWS if prefix % W == W - 1 else 0):
                    toks, _ = tokenize(data, self.cfg, level)
                    if any(t[0] == "M" and t[2] == period and t[1] > period for t in toks):
                        break
                    data = periodic(rng, period, prefix)
                fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[(period + prefix) % 3]
                c = jobs.compress(qs, data, fmt, level, src_offset=rng.randrange(64),
                                  dst_offset=rng.randrange(64), name=f"d{period}/p{prefix}")
                c.period = period
                cases.append(c)
        for k in range(0, len(cases), 16):
            await jobs.post(qs, cases[k:k + 16])
            await d.wait_idle([qs], timeout_cycles=200_000)
        for period in range(1, MAX_PERIOD + 1):
            toks = [t for c in cases if c.period == period for t in c.entry.expected.tokens[0]
                    if t[0] == "M"]
            assert any(t[2] == period for t in toks), \
                f"period {period}: the model has no match at distance {period}"
            assert any(t[2] == period and t[1] > period for t in toks), \
                f"period {period}: the model has no match at distance {period} longer than it"
        jobs.check_all(cases)
