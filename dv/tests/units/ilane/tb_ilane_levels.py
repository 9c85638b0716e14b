"""zlib levels 0 to 9 with the default, filtered, Huffman-only, RLE and fixed strategies, each
combination in raw, zlib and gzip (150 streams), on text, binary, run, random, mixed and
overlap data of 300 B to 40 KiB, window sizes 2^9 to 2^15 and memLevel 1 to 9 (short blocks at
the small memLevels), with random backpressure on all ports."""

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
        strategies = (zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY, zlib.Z_RLE,
                      zlib.Z_FIXED)
        for level in range(10):
            for strat in strategies:
                for f, fmt in enumerate(("raw", "zlib", "gzip")):
                    n = LENGTHS[(level + 2 * f + strat) % len(LENGTHS)] // 4
                    kind = kinds[(level + f + strat) % len(kinds)]
                    data = casegen.KINDS[kind](rng.getrandbits(32), n)
                    wlog = rng.choice((9, 12, 15, 15))
                    s = C.zstream(data, level, strat, fmt, wbits_log2=wlog,
                                  memlevel=rng.randint(1, 9))
                    jobs.append(Job(s, fmt, plain=data,
                                    name=f"{fmt}/l{level}/s{strat}/{kind}/n{n}/w{wlog}"))
        await self.run_jobs(jobs, "levels", factor=3)
