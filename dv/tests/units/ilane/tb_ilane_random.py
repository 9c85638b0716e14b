"""Random streams (zlib levels 0 to 9 with a random strategy: fixed, default, filtered,
Huffman-only or RLE; all formats, every data kind, lengths 0 to 20000, random window sizes and
memLevel, sometimes a gather-list source) with heavy random backpressure and latency on every
port."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneRandomTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.4, burst=6)

    async def body(self):
        rng = self.rng
        jobs = []
        total = 0
        i = 0
        while total < 150000:
            kind = rng.choice(sorted(casegen.KINDS))
            r = rng.random()
            n = rng.randint(0, 40) if r < 0.3 else rng.randint(41, 3000) if r < 0.85 else \
                rng.randint(3001, 20000)
            data = casegen.KINDS[kind](rng.getrandbits(32), n)
            fmt = rng.choice(("raw", "zlib", "gzip"))
            level = rng.randint(0, 9)
            strat = rng.choice((zlib.Z_FIXED, zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED,
                                zlib.Z_HUFFMAN_ONLY, zlib.Z_RLE))
            s = C.zstream(data, level, strat, fmt, wbits_log2=rng.randint(9, 15),
                          memlevel=rng.randint(1, 9))
            gather = int(rng.random() < 0.2)
            jobs.append(Job(s, fmt, plain=data, gather=gather,
                            gather_cnt=rng.randint(1, 9) if gather else 0,
                            name=f"rand{i}/{fmt}/l{level}/{kind}/n{n}"))
            total += n
            i += 1
        await self.run_jobs(jobs, "random", factor=4)
