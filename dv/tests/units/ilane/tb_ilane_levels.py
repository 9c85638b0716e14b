"""zlib level 0 and levels 1 to 9 with the fixed-code strategy, in raw, zlib and gzip, on
text, binary, run, random, mixed and overlap data of 300 B to 40 KiB, window sizes 2^9 to
2^15, with random backpressure on all ports."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

LENGTHS = (300, 1000, 4096, 5000, 12000, 16384, 40000)


@pyuvm.test()
class IlaneLevelsTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.15, burst=4)

    async def body(self):
        rng = self.rng
        kinds = sorted(casegen.KINDS)
        jobs = []
        for level in range(10):
            for f, fmt in enumerate(("raw", "zlib", "gzip")):
                n = LENGTHS[(level + 2 * f) % len(LENGTHS)]
                kind = kinds[(level + f) % len(kinds)]
                data = casegen.KINDS[kind](rng.getrandbits(32), n)
                strat = zlib.Z_DEFAULT_STRATEGY if level == 0 else zlib.Z_FIXED
                wlog = rng.choice((9, 12, 15, 15))
                s = C.zstream(data, level, strat, fmt, wbits_log2=wlog,
                              memlevel=rng.randint(1, 9))
                jobs.append(Job(s, fmt, plain=data, name=f"{fmt}/l{level}/{kind}/n{n}/w{wlog}"))
        await self.run_jobs(jobs, "levels", factor=3)
