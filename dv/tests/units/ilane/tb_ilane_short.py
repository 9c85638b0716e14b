"""Every length from 0 to 40 bytes and a few up to 300, in raw, zlib and gzip, at zlib level 0
(stored blocks) and levels 1 to 9 with the fixed-code strategy, text, binary, run and random
data, with random backpressure on all ports."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

KINDS = ("text", "binary", "runs", "incompressible", "overlaps")


@pyuvm.test()
class IlaneShortTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        jobs = []
        lengths = list(range(41)) + [63, 64, 65, 127, 128, 129, 255, 256, 257, 300]
        for i, n in enumerate(lengths):
            for f, fmt in enumerate(("raw", "zlib", "gzip")):
                level = (i + 3 * f) % 10
                kind = KINDS[(i + f) % len(KINDS)]
                data = casegen.KINDS[kind](1000 * i + f, n)
                strat = zlib.Z_DEFAULT_STRATEGY if level == 0 else zlib.Z_FIXED
                s = C.zstream(data, level, strat, fmt)
                jobs.append(Job(s, fmt, plain=data, name=f"{fmt}/l{level}/{kind}/n{n}"))
        await self.run_jobs(jobs, "short", factor=3)
