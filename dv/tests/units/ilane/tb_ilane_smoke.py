"""A few short streams of each format and block kind (stored, fixed), no backpressure: the
first thing to pass."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneSmokeTest(IlaneBaseTest):
    def timing(self):
        return Timing.none()

    async def body(self):
        jobs = []
        for n in (0, 1, 5, 100, 1000):
            data = casegen.text(n, n)
            for fmt in ("raw", "zlib", "gzip"):
                for level, strat in ((0, zlib.Z_DEFAULT_STRATEGY), (6, zlib.Z_FIXED)):
                    s = C.zstream(data, level, strat, fmt)
                    jobs.append(Job(s, fmt, plain=data, name=f"{fmt}/l{level}/n{n}"))
        await self.run_jobs(jobs, "smoke")
